"""Register tests at the top level: reset values, refused writes, strobes, interrupts and counter clear."""

import cocotb
from mfb_model import Build, MfbModel

from mfb_driver import (COEF_BASE, CTRL_CLEAR, CTRL_ENABLE, GD_BASE, REGISTERS, RESP_OKAY, RESP_SLVERR,
                        STATUS_IDLE, Driver, IRQ_BITS, build_reset_values)
from mfb_env import MfbEnv

UNMAPPED = [0x044, 0x04C, 0x060, 0x07C, 0x098, 0x09C, 0x0B8, 0x0FC, 0x160, 0x3FC, 0x7FC]


async def bring_up(dut, seed):
    env = MfbEnv(dut, seed=seed)
    await env.start()
    driver = Driver(env)
    ident = await driver.read_value("ID")
    build = Build.large() if (ident >> 8) & 0xFF else Build.small()
    driver.model = MfbModel(build, ring_capacity=False)
    return env, driver, build


def finish(env):
    errors = env.collect_errors()
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value, and unmapped or out-of-build addresses answer SLVERR with zero."""
    env, driver, build = await bring_up(dut, 201)
    by_build = build_reset_values(build)
    for name, (address, _, reset) in REGISTERS.items():
        expected = by_build[name] if reset is None else reset
        value, resp = await driver.read(name)
        assert resp == RESP_OKAY, f"{name} read answered {resp}"
        assert value == expected, f"{name} reads {value:#x} after reset, expected {expected:#x}"
        model_value, model_resp = driver.model.read_reg(address)
        assert (model_value, model_resp) == (value, "OKAY"), f"{name}: the model reads {model_value:#x}"

    for k in range(build.templates):
        value, resp = await driver.read(GD_BASE + 4 * k)
        assert (value, resp) == (0, RESP_OKAY), f"GD[{k}] reads {value:#x} ({resp}) after reset"
        for j in (0, build.taps - 1):
            value, resp = await driver.read(COEF_BASE + 4 * (32 * k + j))
            assert (value, resp) == (0, RESP_OKAY), f"COEF[{k}][{j}] reads {value:#x} ({resp}) after reset"

    # read-only registers refuse writes and keep their value
    for name, (address, access, reset) in REGISTERS.items():
        if access != "RO":
            continue
        before = await driver.read_value(name)
        await driver.write(name, ~before & 0xFFFFFFFF, expect=RESP_SLVERR)
        after = await driver.read_value(name)
        assert after == before, f"{name} changed from {before:#x} to {after:#x} on a refused write"

    outside = UNMAPPED + [GD_BASE + 4 * build.templates, COEF_BASE + 4 * build.taps,
                          COEF_BASE + 4 * 32 * build.templates]
    for address in outside:
        value, resp = await driver.read(address)
        assert resp == RESP_SLVERR, f"read of {address:#05x} answered {resp}, expected SLVERR"
        assert value == 0, f"read of {address:#05x} returned {value:#x}, expected zero"
        resp = await driver.write(address, 0x5A5A5A5A)
        assert resp == RESP_SLVERR, f"write to {address:#05x} answered {resp}, expected SLVERR"
    finish(env)


@cocotb.test()
async def test_refused_writes(dut):
    """Out-of-range values, idle-only registers while enabled, and the active bank are refused unchanged."""
    env, driver, build = await bring_up(dut, 202)
    active = build_reset_values(build)["ACTIVE"]

    for beams, trials in ((0, 1), (build.beams + 1, 1), (1, 0), (1, build.trials + 1)):
        await driver.write("ACTIVE", beams | trials << 16, expect=RESP_SLVERR)
        assert await driver.read_value("ACTIVE") == active, f"a refused ACTIVE write of {beams}, {trials} landed"
    await driver.write("ACTIVE", 1 | 3 << 16, expect=RESP_OKAY)
    assert await driver.read_value("ACTIVE") == 1 | 3 << 16

    # writes that need idle
    await driver.write("RING_SIZE", 16, expect=RESP_OKAY)
    await driver.write("CTRL", CTRL_ENABLE, expect=RESP_OKAY)
    status = await driver.read_value("STATUS")
    assert not status & STATUS_IDLE, f"STATUS {status:#x} still idle after enable"
    for name in ("EPOCH", "ACTIVE", "CTX_BASE_LO", "CTX_BASE_HI", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE"):
        before = await driver.read_value(name)
        await driver.write(name, 0x1234_5400, expect=RESP_SLVERR)
        assert await driver.read_value(name) == before, f"{name} changed while the block was enabled"

    # the active threshold bank is refused while enabled, the inactive one and the window are not
    bank = (await driver.read_value("STATUS") >> 1) & 1
    await driver.write(f"DET{bank}", 0x00B00, expect=RESP_SLVERR)
    await driver.write(f"DET{1 - bank}", 0x00B00, expect=RESP_OKAY)
    await driver.write(GD_BASE, 0x33, expect=RESP_OKAY)
    assert await driver.read_value(f"DET{bank}") == 0x00A00
    assert await driver.read_value(f"DET{1 - bank}") == 0x00B00

    # a tail that moves past the head is refused
    await driver.write("RING_TAIL", 1, expect=RESP_SLVERR)
    await driver.write("RING_TAIL", 0, expect=RESP_OKAY)

    # disable, wait for idle and write again
    await driver.write("CTRL", 0, expect=RESP_OKAY)
    for _ in range(200):
        if await driver.read_value("STATUS") & STATUS_IDLE:
            break
    else:
        raise AssertionError("STATUS.idle did not return after disable with no traffic")
    driver.model.flush()
    await driver.write("EPOCH", 7, expect=RESP_OKAY)
    await driver.write(f"DET{bank}", 0x00C00, expect=RESP_OKAY)
    assert await driver.read_value("EPOCH") == 7
    finish(env)


@cocotb.test()
async def test_strobes_interrupts_and_counter_clear(dut):
    """Partial strobes, write-one-to-clear status with the irq pin, and the counter clear."""
    env, driver, build = await bring_up(dut, 203)

    await driver.write("LINK0", 0xABCD, strb=0x1, expect=RESP_OKAY)
    assert await driver.read_value("LINK0") == 0xCD, "a byte strobe wrote more than its byte"
    await driver.write("LINK0", 0x1200, strb=0x2, expect=RESP_OKAY)
    assert await driver.read_value("LINK0") == 0x12CD
    await driver.write("DET0", 0x0F_FFFF, strb=0x4, expect=RESP_OKAY)
    assert await driver.read_value("DET0") == 0x0F0A00

    # stray data beats with no block give one run in CNT_LONG
    await driver.write("IRQ_ENABLE", 0x3F, expect=RESP_OKAY)
    await driver.write("CTRL", CTRL_ENABLE, expect=RESP_OKAY)
    beats = [(0x1111_2222_3333_4444 + n, 0, int(n == 5)) for n in range(6)]
    for tdata, tuser, tlast in beats:
        driver.model.push_beat(tdata, tuser, bool(tlast))
    env.send_beats(beats)
    await env.wait_stream_drained()
    await env.wait_cycles(50)
    assert await driver.read_value("CNT_LONG") == 1, "stray data beats were not counted once"

    await driver.write("CTRL", 0, expect=RESP_OKAY)
    for _ in range(200):
        if await driver.read_value("STATUS") & STATUS_IDLE:
            break
    else:
        raise AssertionError("STATUS.idle did not return after disable")
    driver.model.flush()
    status = await driver.read_value("IRQ_STATUS")
    assert status >> IRQ_BITS["idle"] & 1, f"IRQ_STATUS {status:#x} lacks the idle event"
    assert int(dut.irq.value) == 1, "irq is low with an enabled status bit set"
    await driver.write("IRQ_STATUS", status, expect=RESP_OKAY)
    await env.wait_cycles(3)
    assert await driver.read_value("IRQ_STATUS") == 0, "IRQ_STATUS did not clear on write one"
    assert int(dut.irq.value) == 0, "irq stayed high after the status was cleared"

    await driver.write("CTRL", CTRL_CLEAR, expect=RESP_OKAY)
    assert await driver.read_value("CTRL") & CTRL_CLEAR == 0, "CTRL bit 4 does not read zero"
    assert await driver.read_value("CNT_LONG") == 0, "the counter clear left CNT_LONG"
    finish(env)
