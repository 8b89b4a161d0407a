"""Template selector unit tests against Python's max with ties to the lower index"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

SNR_W = 20
GD_W = 9
DESC_W = 83


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("fir_slot_valid", "fir_slot_level", "fir_slot_pos", "fir_slot_first", "fir_slot_last",
                 "fir_slot_bank", "fir_slot_desc", "fir_slot_short", "fir_slot_y", "fir_slot_gd"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await Timer(5, unit="ns")
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def make_outputs(templates, style):
    limit = (1 << (SNR_W - 1)) - 1
    if style == "ties":
        values = [random.choice((-5, 0, 7)) for _ in range(templates)]
    elif style == "extreme":
        values = [random.choice((-limit - 1, limit, -1, 0)) for _ in range(templates)]
    else:
        values = [random.randint(-limit - 1, limit) for _ in range(templates)]
    return values


@cocotb.test()
async def test_argmax_and_pass_through(dut):
    """Random, tied and extreme outputs, with idle clocks, against the lowest index of the maximum"""
    random.seed(31)
    templates = len(dut.fir_slot_y) // SNR_W
    await start(dut)
    sent = []
    received = []

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.sel_slot_valid.value):
                first = int(dut.sel_slot_first.value)
                received.append((int(dut.sel_slot_level.value), int(dut.sel_slot_pos.value), first,
                                 int(dut.sel_slot_last.value), int(dut.sel_slot_bank.value),
                                 int(dut.sel_slot_short.value),
                                 int(dut.sel_slot_desc.value) if first else None,
                                 int(dut.sel_slot_y.value), int(dut.sel_slot_gd.value),
                                 signed(int(dut.sel_slot_best.value), SNR_W), int(dut.sel_slot_best_k.value)))

    cocotb.start_soon(monitor())
    ties = 0
    for number in range(3000):
        if random.random() < 0.2:
            dut.fir_slot_valid.value = 0
            await RisingEdge(dut.clk)
            continue
        values = make_outputs(templates, random.choice(("random", "ties", "extreme")))
        best = max(values)
        best_k = values.index(best)
        ties += values.count(best) > 1
        y = sum((v & 0xFFFFF) << (SNR_W * k) for k, v in enumerate(values))
        gd = random.getrandbits(GD_W * templates)
        first = int(number % 97 == 0)
        desc = random.getrandbits(DESC_W)
        side = (random.randrange(4), random.randrange(256), first, random.randint(0, 1), random.randint(0, 1),
                random.randint(0, 1))
        dut.fir_slot_valid.value = 1
        dut.fir_slot_level.value = side[0]
        dut.fir_slot_pos.value = side[1]
        dut.fir_slot_first.value = side[2]
        dut.fir_slot_last.value = side[3]
        dut.fir_slot_bank.value = side[4]
        dut.fir_slot_short.value = side[5]
        dut.fir_slot_desc.value = desc
        dut.fir_slot_y.value = y
        dut.fir_slot_gd.value = gd
        sent.append(side + (desc if first else None, y, gd, best, best_k))
        await RisingEdge(dut.clk)
    dut.fir_slot_valid.value = 0
    await ClockCycles(dut.clk, 10)

    assert ties > 100, f"only {ties} tied slots in the stimulus"
    assert len(received) == len(sent), f"{len(received)} slots out, {len(sent)} in"
    for index, (want, got) in enumerate(zip(sent, received)):
        assert got == want, f"slot {index}: got {got}, expected {want}"
