"""Registers of the front end: reset values, access rules, the plan window, idle-only writes and the plan check."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra
from mfb_fdmt_model import ADDRESS, COUNTERS, MASK_WINDOW, OKAY, PLAN_ROWS, ROWS_CAP, SLVERR, active_word

CTRL_ENABLE = 0x1
CTRL_SWAP = 0x2
CTRL_CLEAR = 0x10
STATUS_IDLE = 0x1
STATUS_BANK = 0x2
STATUS_ENABLED = 0x8
STATUS_PLAN = 0x10
IRQ_PLAN = 0x1
IRQ_ALL = 0x3F
Q16_ONE = 65536

IDLE_ONLY = ["ACTIVE", "OUT_OFFSET", "OUT_SHIFT", "FILL", "BASE_LO", "BASE_HI", "PLAN_INDEX", "PLAN_WINDOW"]

# Stored bits of the read-write registers after a write of all ones
ALL_ONES = {"OUT_OFFSET": 0xFFFFFF, "OUT_SHIFT": 0x1F, "FILL": 0xFF, "BASE_LO": 0xFFFFF000, "BASE_HI": 0xFFFFFFFF,
            "PLAN_INDEX": 0xFFFFF, "PLAN_WINDOW": 0xFFFF, "IRQ_ENABLE": IRQ_ALL}


def build_words(build):
    return {
        "ID": 0x4644 << 16 | int(build.large_build) << 8 | 1,
        "SIZE0": build.beams | build.channels << 8,
        "SIZE1": build.trials | build.block << 16,
        "SIZE2": build.levels | build.subbands << 8 | build.cache_beats << 16,
    }


def reset_words(build):
    words = dict(build_words(build), CTRL=0, STATUS=STATUS_IDLE, ACTIVE=active_word(build.beams, build.trials),
                 OUT_OFFSET=0, OUT_SHIFT=0, FILL=0, BASE_LO=0, BASE_HI=0, PLAN_INDEX=0, PLAN_DATA=0, PLAN_WINDOW=0,
                 IRQ_ENABLE=0, IRQ_STATUS=0)
    words.update({name: 0 for name in COUNTERS})
    for level in range(build.levels + 1):
        words[PLAN_ROWS + 4 * level] = 0
    for word in range(build.channels // 32):
        words[MASK_WINDOW + 4 * word] = 0
    return words


def unmapped(build):
    return [0x03C, PLAN_ROWS + 4 * (build.levels + 1), 0x05C, 0x068, 0x0FC, 0x100 + 4 * len(COUNTERS), 0x3FC,
            MASK_WINDOW + 4 * (build.channels // 32), 0x7FC, 0xFFC]


async def expect_words(bench, words, when):
    for name, value in words.items():
        seen = await bench.read(name)
        label = name if isinstance(name, str) else f"{name:#05x}"
        if seen != value:
            bench.error(f"{label} reads {seen:#x} {when}, expected {value:#x}")


async def reset_block(bench, cycles=6):
    """Reset in the middle of the test, then one register read in the first clock the port can take it."""
    dut = bench.dut
    dut.rst_n.value = 0
    await bench.cycles(cycles)
    bench.model.reset()
    dut.rst_n.value = 1
    return await bench.read("ID")


@cocotb.test()
async def test_reset_values(dut):
    """Every register, counter and mask word reads its reset value, both after power-up from random inputs and
    after a second reset that follows writes to every writable register."""
    bench = FdmtBench(dut, seed=61)
    build = await bench.start()
    words = reset_words(build)
    await expect_words(bench, words, "after power-up")
    if int(dut.irq.value):
        bench.error("irq is high after power-up")

    # write everything, then reset again and read at once
    for name, value in ALL_ONES.items():
        await bench.write(name, 0xFFFFFFFF)
    await bench.write("ACTIVE", active_word(1, 1))
    for level in range(build.levels + 1):
        await bench.write(PLAN_ROWS + 4 * level, 0xFFFF)
    for word in range(build.channels // 32):
        await bench.write(MASK_WINDOW + 4 * word, 0x5A5A0000 | word)
    await bench.write("CTRL", CTRL_ENABLE, expect=SLVERR)
    ident = await reset_block(bench)
    if ident != words["ID"]:
        bench.error(f"ID reads {ident:#x} in the first read after a reset")
    await expect_words(bench, words, "after a second reset")
    if int(dut.irq.value):
        bench.error("irq is high after the second reset")
    bench.figure(f"{len(words)} registers, counters and mask words checked twice")
    bench.report("reset values")


@cocotb.test()
async def test_access_rules(dut):
    """Unmapped and read-only addresses, stored bits, byte strobes, the range of ACTIVE, and the interrupt's
    status, enable and clear."""
    bench = FdmtBench(dut, seed=62)
    build = await bench.start()

    for address in unmapped(build):
        value = await bench.read(address, expect=SLVERR)
        if value:
            bench.error(f"unmapped {address:#05x} reads {value:#x}, expected 0")
        await bench.write(address, 0x12345678, expect=SLVERR)
    for name in list(build_words(build)) + ["STATUS", "CNT_SPECTRA", "CNT_AXI_RERR"]:
        before = await bench.read(name)
        await bench.write(name, 0xFFFFFFFF, expect=SLVERR)
        if await bench.read(name) != before:
            bench.error(f"a refused write changed {name}")

    # stored bits
    for name, value in ALL_ONES.items():
        await bench.write(name, 0xFFFFFFFF)
        seen = await bench.read(name)
        if seen != value:
            bench.error(f"{name} reads {seen:#x} after writing all ones, expected {value:#x}")
        await bench.write(name, 0)
    for level in range(build.levels + 1):
        await bench.write(PLAN_ROWS + 4 * level, 0xFFFFFFFF)
        if await bench.read(PLAN_ROWS + 4 * level) != 0xFFFF:
            bench.error(f"PLAN_ROWS[{level}] does not keep 16 bits")
    for word in range(build.channels // 32):
        await bench.write(MASK_WINDOW + 4 * word, 0xFFFFFFFF)
        if await bench.read(MASK_WINDOW + 4 * word) != 0xFFFFFFFF:
            bench.error(f"MASK[{word}] does not keep 32 bits")
    if await bench.read("PLAN_DATA") != 0:
        bench.error("PLAN_DATA does not read 0")

    # byte strobes
    await bench.write("OUT_OFFSET", 0x112233)
    await bench.write("OUT_OFFSET", 0xAABBCCDD, strobe=0b0100)
    seen = await bench.read("OUT_OFFSET")
    if seen != 0xBB2233:
        bench.error(f"OUT_OFFSET reads {seen:#x} after a write of byte 2, expected 0xbb2233")
    await bench.write(MASK_WINDOW, 0x11223344)
    await bench.write(MASK_WINDOW, 0xAABBCCDD, strobe=0b0110)
    seen = await bench.read(MASK_WINDOW)
    if seen != 0x11BBCC44:
        bench.error(f"MASK[0] reads {seen:#x} after a write of bytes 1 and 2, expected 0x11bbcc44")

    # ACTIVE keeps its value when a field is out of range
    await bench.write("ACTIVE", active_word(1, 5))
    for beams, trials in ((0, 5), (build.beams + 1, 5), (1, 0), (1, build.trials + 1), (15, 0x7FF)):
        await bench.write("ACTIVE", active_word(beams, trials), expect=SLVERR)
    if await bench.read("ACTIVE") != active_word(1, 5):
        bench.error("a refused ACTIVE write changed it")
    await bench.write("ACTIVE", 0xF800FFF0 | active_word(build.beams, build.trials))
    seen = await bench.read("ACTIVE")
    if seen != active_word(build.beams, build.trials):
        bench.error(f"ACTIVE reads {seen:#x} after a write with bits outside its fields")

    # interrupt: a refused enable sets the plan bit, which stays until cleared by writing 1
    await bench.write("CTRL", CTRL_ENABLE, expect=SLVERR)
    status = await bench.read("STATUS")
    if status != STATUS_IDLE | STATUS_PLAN:
        bench.error(f"STATUS reads {status:#x} after a refused enable, expected {STATUS_IDLE | STATUS_PLAN:#x}")
    if await bench.read("IRQ_STATUS") != IRQ_PLAN or int(dut.irq.value):
        bench.error("a refused enable did not set IRQ_STATUS.plan alone, or irq rose while disabled in IRQ_ENABLE")
    await bench.write("IRQ_ENABLE", IRQ_ALL ^ IRQ_PLAN)
    await bench.cycles(4)
    if int(dut.irq.value):
        bench.error("irq high with the plan bit not enabled")
    await bench.write("IRQ_ENABLE", IRQ_PLAN)
    await bench.cycles(4)
    if not int(dut.irq.value):
        bench.error("irq low with IRQ_STATUS.plan set and enabled")
    await bench.write("IRQ_STATUS", IRQ_ALL ^ IRQ_PLAN)
    if await bench.read("IRQ_STATUS") != IRQ_PLAN:
        bench.error("writing 0 to IRQ_STATUS.plan cleared it")
    await bench.write("IRQ_STATUS", IRQ_PLAN)
    await bench.cycles(4)
    if await bench.read("IRQ_STATUS") != 0 or int(dut.irq.value):
        bench.error("writing 1 to IRQ_STATUS.plan did not clear it and the interrupt")
    if not await bench.read("STATUS") & STATUS_PLAN:
        bench.error("STATUS[4] cleared without an accepted enable")

    # a CTRL write with a refused enable changes nothing else
    await bench.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=SLVERR)
    if await bench.read("STATUS") & STATUS_BANK:
        bench.error("the swap bit of a refused CTRL write took effect")
    await bench.write("CTRL", CTRL_SWAP)
    if not await bench.read("STATUS") & STATUS_BANK:
        bench.error("a swap request while idle did not take effect at once")
    bench.report("access rules")


@cocotb.test()
async def test_plan_window(dut):
    """PLAN_DATA stores at PLAN_INDEX and steps the entry. Entries outside a table, unknown tables and fields out of
    range are refused and leave the index where it was."""
    bench = FdmtBench(dut, seed=63)
    build = await bench.start()
    levels = build.levels
    checked = 0

    async def entry(table, number, data, expect):
        nonlocal checked
        index = table << 16 | number
        await bench.write("PLAN_INDEX", index)
        await bench.write("PLAN_DATA", data, expect=expect)
        seen = await bench.read("PLAN_INDEX")
        want = index + 1 if expect == OKAY else index
        if seen != want:
            bench.error(f"PLAN_INDEX reads {seen:#x} after a PLAN_DATA write to table {table} entry {number} "
                        f"answered {expect}, expected {want:#x}")
        checked += 1

    # initialization row counts, 1 to 4
    for rows, expect in ((0, SLVERR), (1, OKAY), (4, OKAY), (5, SLVERR), (7, SLVERR)):
        await entry(0, build.channels - 1, rows, expect)
    await entry(0, build.channels, 1, SLVERR)

    # merge levels: ratio at most one, rows 1 to 258 - 2^m
    for level in range(1, levels + 1):
        most = 258 - (1 << level)
        last = (build.channels >> level) - 1
        for ratio, rows, expect in ((Q16_ONE, 1, OKAY), (Q16_ONE + 1, 1, SLVERR), (0, most, OKAY),
                                    (0, most + 1, SLVERR), (1000, 0, SLVERR)):
            await entry(level, last, ratio | rows << 17, expect)
        await entry(level, last + 1, 1 << 17, SLVERR)

    # stage-2 ratios
    for table in (8, 9):
        for ratio, expect in ((0, OKAY), (Q16_ONE, OKAY), (Q16_ONE + 1, SLVERR), (0x1FFFF, SLVERR)):
            await entry(table, build.subbands - 1, ratio, expect)
        await entry(table, build.subbands, 0, SLVERR)

    # tables that do not exist in this build
    for table in list(range(levels + 1, 8)) + list(range(10, 16)):
        await entry(table, 0, 1 | 1 << 17, SLVERR)

    # a run of writes steps through the table
    await bench.write("PLAN_INDEX", 8 << 16)
    for number in range(build.subbands):
        await bench.write("PLAN_DATA", 1000 + number)
    seen = await bench.read("PLAN_INDEX")
    if seen != (8 << 16 | build.subbands):
        bench.error(f"PLAN_INDEX reads {seen:#x} after {build.subbands} writes, expected {8 << 16 | build.subbands:#x}")
    bench.figure(f"{checked} plan entries written and checked, {levels + 1} merge and initialization tables")
    bench.report("plan window")


@cocotb.test()
async def test_writes_refused_while_running(dut):
    """While the block runs, every idle-only register refuses writes and keeps its value. The mask window, the
    interrupt registers and the counter clear stay writable, and a second enable changes nothing. After the disable
    and idle the same writes are accepted."""
    bench = FdmtBench(dut, seed=64)
    build = await bench.start()
    await bench.configure(top=10 * build.channels, beams=2)
    spectra = Spectra(build, 64, 40)
    bench.send_indices(0, 40, spectra)
    await bench.wait_until(bench.source.idle, 1_000_000, "the input going in")
    await bench.cycles(32)

    status = await bench.read("STATUS")
    if status & (STATUS_IDLE | STATUS_ENABLED) != STATUS_ENABLED:
        bench.error(f"STATUS reads {status:#x} while running")
    before = {name: await bench.read(name) for name in IDLE_ONLY}
    for name in IDLE_ONLY:
        await bench.write(name, before[name] ^ 0x00010001, expect=SLVERR)
    await bench.write("PLAN_DATA", 1, expect=SLVERR)
    for level in range(build.levels + 1):
        await bench.write(PLAN_ROWS + 4 * level, 1, expect=SLVERR)
    after = {name: await bench.read(name) for name in IDLE_ONLY}
    for name in IDLE_ONLY:
        if after[name] != before[name]:
            bench.error(f"{name} changed from {before[name]:#x} to {after[name]:#x} by a refused write")
    if await bench.read(PLAN_ROWS) != bench.plan.totals[0]:
        bench.error("PLAN_ROWS[0] changed by a refused write")

    # writable at any time
    await bench.write(MASK_WINDOW + 4, 0x0F0F0F0F)
    if await bench.read(MASK_WINDOW + 4) != 0x0F0F0F0F:
        bench.error("the mask window did not take a write while running")
    await bench.write(MASK_WINDOW + 4, 0)
    await bench.write("IRQ_ENABLE", 0x3)
    await bench.write("CTRL", CTRL_ENABLE)
    if await bench.read("CNT_SPECTRA") != 40 * bench.beams:
        bench.error("CNT_SPECTRA does not count the admitted spectra")
    await bench.write("CTRL", CTRL_ENABLE | CTRL_CLEAR)
    for name in COUNTERS:
        if await bench.read(name):
            bench.error(f"{name} not cleared by CTRL[4]")

    await bench.disable_and_idle()
    for name in ("OUT_SHIFT", "FILL", "PLAN_WINDOW"):
        await bench.write(name, 3)
        if await bench.read(name) != 3:
            bench.error(f"{name} refused a write while idle")
    bench.figure(f"{len(IDLE_ONLY) + build.levels + 2} idle-only registers refused while running, "
                 f"STATUS {status:#x} while running")
    bench.report("writes refused while running")


@cocotb.test()
async def test_plan_does_not_fit(dut):
    """An enable is refused while any declared row total is zero or above its capacity, or the declared window is
    zero or above the cache. Totals at the capacities are accepted, and a refused block then runs a real plan that is
    compared with the model."""
    bench = FdmtBench(dut, seed=65)
    build = await bench.start()
    await bench.configure(top=2 * build.channels, beams=2, enable=False)
    caps = ROWS_CAP[build.name]
    refused = 0

    async def refuse(address, value, label):
        nonlocal refused
        good = await bench.read(address)
        await bench.write(address, value)
        await bench.write("CTRL", CTRL_ENABLE, expect=SLVERR)
        status = await bench.read("STATUS")
        if status & (STATUS_IDLE | STATUS_ENABLED | STATUS_PLAN) != STATUS_IDLE | STATUS_PLAN:
            bench.error(f"STATUS reads {status:#x} after the enable was refused for {label}")
        if not await bench.read("IRQ_STATUS") & IRQ_PLAN:
            bench.error(f"IRQ_STATUS.plan not set after the enable was refused for {label}")
        await bench.write("IRQ_STATUS", IRQ_PLAN)
        await bench.write(address, good)
        refused += 1

    for level in range(build.levels + 1):
        await refuse(PLAN_ROWS + 4 * level, 0, f"PLAN_ROWS[{level}] = 0")
        await refuse(PLAN_ROWS + 4 * level, caps[level] + 1, f"PLAN_ROWS[{level}] above {caps[level]}")
    await refuse(ADDRESS["PLAN_WINDOW"], 0, "PLAN_WINDOW = 0")
    await refuse(ADDRESS["PLAN_WINDOW"], build.cache_beats + 1, f"PLAN_WINDOW above {build.cache_beats}")

    # totals exactly at the capacities fit
    for level in range(build.levels + 1):
        await bench.write(PLAN_ROWS + 4 * level, caps[level])
    await bench.write("PLAN_WINDOW", build.cache_beats)
    await bench.write("CTRL", CTRL_ENABLE)
    status = await bench.read("STATUS")
    if status & (STATUS_ENABLED | STATUS_PLAN) != STATUS_ENABLED:
        bench.error(f"STATUS reads {status:#x} after an enable at the capacities, expected enabled and no plan bit")
    await bench.disable_and_idle()

    # the real plan runs and matches the model
    for level, total in enumerate(bench.plan.totals):
        await bench.write(PLAN_ROWS + 4 * level, total)
    await bench.write("PLAN_WINDOW", bench.plan.window)
    await bench.write("CTRL", CTRL_ENABLE)
    count = build.block + build.trials + 8
    spectra = Spectra(build, 65, count)
    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    bench.figure(f"{refused} enables refused, block sets sent afterwards {len(bench.observed_sets())}")
    if not bench.observed_sets():
        bench.miss("no block set sent after the refusals")
    bench.report("plan that does not fit")
