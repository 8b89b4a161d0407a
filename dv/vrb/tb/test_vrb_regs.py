"""Registers: reset values, access rules, the delay table, refusals while draining, counters and the interrupt."""

import cocotb

from vrb_model import COUNTERS, registers

from vrb_bench import SLVERR, VrbBench, landed_ring


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value from a random start state."""
    bench = VrbBench(dut, seed=41)
    build = await bench.start()
    expected = dict(registers.RESET, STATUS=0x3, **registers.build_values(build))
    expected.pop("DELAY_INDEX")
    for name, value in expected.items():
        seen = await bench.read(name)
        assert seen == value, f"{name} reads {seen:#x} after reset, expected {value:#x}"
    for name in COUNTERS:
        assert await bench.read(name) == 0, f"{name} is not zero after reset"
    assert await bench.read("DELAY_INDEX") == 0
    assert int(dut.irq.value) == 0


@cocotb.test()
async def test_access_rules(dut):
    """Unmapped and read-only addresses, field ranges, strobes, and the delay table's index and sign."""
    bench = VrbBench(dut, seed=42)
    build = await bench.start()
    for address in (0x00C, 0x058, 0x0FC, 0x144, 0xFFC):
        assert await bench.read(address, expect=SLVERR) == 0
        await bench.write(address, 0x1234, expect=SLVERR)
    for name in ("ID", "SIZE0", "SIZE1", "STATUS", "CNT_PKT", "CNT_CUT"):
        before = await bench.read(name)
        await bench.write(name, 0xFFFFFFFF, expect=SLVERR)
        assert await bench.read(name) == before
    for value in (0, 1, 25, 31):
        await bench.write("F", value, expect=SLVERR)
    await bench.write("F", 24)
    assert await bench.read("F") == 24
    await bench.write("DELAY_INDEX", build.channels, expect=SLVERR)
    await bench.write("PRE", 0x11223344)
    await bench.write("PRE", 0xAABBCCDD, strb=0b0100)
    assert await bench.read("PRE") == 0x11BB3344
    await bench.write("DATA_BASE_LO", 0xFFFFFFFF)
    assert await bench.read("DATA_BASE_LO") == 0xFFFFFFFF & ~(build.packet_bytes - 1)
    await bench.write("TAG_BASE_LO", 0xFFFFFFFF)
    assert await bench.read("TAG_BASE_LO") == 0xFFFFFFF0
    await bench.write("RATIO", 0xFFFFFFFF)
    assert await bench.read("RATIO") == 0xFFFFFF

    # the table steps its index on every write and wraps at the last channel
    await bench.write("DELAY_INDEX", build.channels - 2)
    values = [0x7FFFFF, 0x800000, 0x000123]
    for value in values:
        await bench.write("DELAY_DATA", value)
    assert await bench.read("DELAY_INDEX") == 1
    await bench.write("DELAY_INDEX", build.channels - 2)
    assert await bench.read("DELAY_DATA") == 0x7FFFFF
    await bench.write("DELAY_INDEX", build.channels - 1)
    assert await bench.read("DELAY_DATA") == 0xFF800000
    await bench.write("DELAY_INDEX", 0)
    assert await bench.read("DELAY_DATA") == 0x000123
    await bench.finish(drain=False)
    bench.assert_clean()


@cocotb.test()
async def test_writes_refused_while_draining(dut):
    """With dumps queued behind a stalled dump stream and the block disabled, every write that needs idle or
    drained is refused and changes nothing. Once drained, the same writes are accepted."""
    bench = VrbBench(dut, seed=43, dump_ready=0.0)
    await bench.start()
    await bench.configure(f=3, pre=4)
    await landed_ring(bench, [0], range(5))
    for frame in (1, 2, 2):
        bench.send_trigger(*bench.trigger_for_frame(frame))
    await bench.wait_streams()
    await bench.wait_status(0x4)
    await bench.write("CTRL", 0)
    status = await bench.read("STATUS")
    assert status & 0xF == 0x4, f"STATUS {status:#x} while draining, dump in progress and nothing else expected"

    refused = {"RATIO": 0x300, "OFFSET_LO": 5, "OFFSET_HI": 1, "PRE": 9, "POST": 9, "WAIT_LIMIT": 7,
               "DELAY_INDEX": 3, "DELAY_DATA": 0x55, "EPOCH": 0x77, "F": 5, "DATA_BASE_LO": 0x1000,
               "DATA_BASE_HI": 1, "TAG_BASE_LO": 0x10, "TAG_BASE_HI": 1}
    before = {name: await bench.read(name) for name in refused if name != "DELAY_DATA"}
    for name, value in refused.items():
        await bench.write(name, value, expect=SLVERR)
    await bench.read("DELAY_DATA", expect=SLVERR)
    await bench.write("CTRL", 1, expect=SLVERR)
    for name, value in before.items():
        assert await bench.read(name) == value, f"a refused write changed {name}"

    bench.env.sink.ready = 0.6
    await bench.wait_status(0x3)
    for name, value in refused.items():
        if name not in ("DELAY_DATA", "DELAY_INDEX"):
            await bench.write(name, value)
    await bench.write("DELAY_INDEX", 3)
    assert await bench.read("DELAY_DATA") == 0
    await bench.write("CTRL", 1)
    await bench.finish()
    bench.assert_clean()
    assert len(bench.dumps_seen()) == 3


@cocotb.test()
async def test_counters_and_interrupt(dut):
    """Counter clear, write-one-to-clear status bits, and the interrupt line against the enabled bits."""
    bench = VrbBench(dut, seed=44)
    build = await bench.start()
    await bench.configure(f=3, irq_enable=0)
    await landed_ring(bench, [0], range(4))
    bench.send_trigger(*bench.trigger_for_frame(1))
    bench.send_trigger(*bench.trigger_words(0, beam=7), dumped=False)
    await bench.wait_dumps(1)
    await bench.env.cycles(20)
    assert await bench.read("IRQ_STATUS") == 0b011
    assert int(dut.irq.value) == 0, "irq is high with every status bit disabled"
    await bench.write("IRQ_ENABLE", 0b010)
    await bench.env.cycles(2)
    assert int(dut.irq.value) == 1, "irq is low with the drop bit set and enabled"
    await bench.write("IRQ_STATUS", 0b010)
    await bench.env.cycles(2)
    assert int(dut.irq.value) == 0 and await bench.read("IRQ_STATUS") == 0b001
    assert await bench.read("CNT_PKT") == 4 * build.channels
    await bench.write("CTRL", 0x11)
    for name in COUNTERS:
        assert await bench.read(name) == 0, f"{name} survived the counter clear"
    assert await bench.read("CTRL") == 1
    await bench.finish()
    bench.assert_clean()


@cocotb.test()
async def test_write_meets_trigger(dut):
    """A PRE write and a trigger at every offset around each other while idle. The write is checked against the
    queue as it was at its edge, so one that meets the trigger's second beat is accepted and the dump uses it."""
    bench = VrbBench(dut, seed=45)
    await bench.start()
    await bench.configure(f=4)
    await landed_ring(bench, [0], range(8))
    env = bench.env
    meetings = 0
    for number, offset in enumerate(range(-6, 7)):
        await bench.wait_status(0x1, poll=20)
        await env.cycles(20)
        triggers_before = len(env.trace.trig)
        writes_before = len(env.trace.reg_writes)
        write = None
        if offset < 0:
            write = cocotb.start_soon(bench.write("PRE", 16 + number, expect=None))
            await env.cycles(-offset)
        bench.send_trigger(*bench.trigger_for_frame(3))
        if offset >= 0:
            await env.cycles(offset)
            write = cocotb.start_soon(bench.write("PRE", 16 + number, expect=None))
        await write
        await bench.wait_dumps(number + 1, limit=20000)
        word1_cycle = env.trace.trig[triggers_before + 1][0]
        accept = env.trace.reg_writes[writes_before][0]
        meetings += accept == word1_cycle
    await bench.finish()
    bench.assert_clean()
    env.log.info("the write was accepted at the edge of the trigger's second beat %d times", meetings)
    assert meetings, "no offset put the write and the trigger on the same edge"
