"""Sorting networks against Python's sorted() with random keys"""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

# name: (count, key width, tag width, latency, signed keys, merger, folded)
# A folded network takes its next set on the clock the previous one leaves.
NETWORKS = {
    "oem": (32, 16, 5, 15, True, False, False),
    "sort4": (4, 20, 4, 3, False, False, True),
    "sort16": (16, 19, 5, 10, False, False, True),
    "merge4": (4, 20, 4, 3, False, True, True),
    "merge16": (16, 19, 5, 5, False, True, True),
}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(elements, key_width, tag_width):
    word = 0
    for index, (key, tag) in enumerate(elements):
        elem = ((key & ((1 << key_width) - 1)) << tag_width) | tag
        word |= elem << (index * (key_width + tag_width))
    return word


def unpack(word, count, key_width, tag_width, is_signed):
    elements = []
    for index in range(count):
        elem = (word >> (index * (key_width + tag_width))) & ((1 << (key_width + tag_width)) - 1)
        key = elem >> tag_width
        if is_signed:
            key = signed(key, key_width)
        elements.append((key, elem & ((1 << tag_width) - 1)))
    return elements


def draw_keys(count, key_width, is_signed, spread):
    """Random keys, from a narrow range when spread is small so that ties are common"""
    low = -(1 << (key_width - 1)) if is_signed else 0
    high = (1 << (key_width - 1)) - 1 if is_signed else (1 << key_width) - 1
    if spread is not None:
        centre = random.randint(low, high - spread)
        return [random.randint(centre, centre + spread) for _ in range(count)]
    return [random.randint(low, high) for _ in range(count)]


def draw_set(name, spread):
    count, key_width, tag_width, _, is_signed, _, _ = NETWORKS[name]
    keys = draw_keys(count, key_width, is_signed, spread)
    return [(key, random.getrandbits(tag_width)) for key in keys]


def expected(name, stimulus):
    """Reference result and a description of what must match exactly"""
    count, merger = NETWORKS[name][0], NETWORKS[name][5]
    if name == "oem":
        return sorted(stimulus, key=lambda elem: elem[0])
    if not merger:
        return sorted(stimulus, key=lambda elem: elem[0], reverse=True)
    kept, new = stimulus
    return sorted(kept + new, key=lambda elem: elem[0], reverse=True)[:count]


def check(name, stimulus, result):
    want = expected(name, stimulus)
    assert [elem[0] for elem in result] == [elem[0] for elem in want], (
        f"{name}: keys {[e[0] for e in result]} expected {[e[0] for e in want]}"
    )
    count, merger = NETWORKS[name][0], NETWORKS[name][5]
    pool = Counter(stimulus[0] + stimulus[1]) if merger else Counter(stimulus)
    taken = Counter(result)
    assert all(taken[elem] <= pool[elem] for elem in taken), f"{name}: an element was invented or duplicated"
    if not merger:
        assert taken == pool, f"{name}: elements lost"
    else:
        # Every element strictly above the smallest kept key must have been kept
        least = min(elem[0] for elem in result)
        assert all(taken[elem] == pool[elem] for elem in pool if elem[0] > least), f"{name}: a larger element was dropped"


class Network:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.count, self.key_width, self.tag_width, self.latency, self.signed, self.merger, folded = NETWORKS[name]
        self.spacing = self.latency if folded else 1
        self.free_at = 0
        self.in_valid = getattr(dut, f"{name}_in_valid")
        self.out_valid = getattr(dut, f"{name}_out_valid")
        self.out_data = getattr(dut, f"{name}_out_data")
        self.pending = []
        self.checked = 0

    def drive(self, cycle, stimulus):
        self.in_valid.value = 1 if stimulus is not None else 0
        if stimulus is None:
            return
        assert self.ready(cycle), f"{self.name}: a set driven while the network is busy"
        self.free_at = cycle + self.spacing
        if self.merger:
            kept, new = stimulus
            getattr(self.dut, f"{self.name}_in_kept").value = pack(kept, self.key_width, self.tag_width)
            getattr(self.dut, f"{self.name}_in_new").value = pack(new, self.key_width, self.tag_width)
        else:
            getattr(self.dut, f"{self.name}_in_data").value = pack(stimulus, self.key_width, self.tag_width)
        self.pending.append((cycle + self.latency, stimulus))

    def ready(self, cycle):
        return cycle >= self.free_at

    def sample(self, cycle):
        if not int(self.out_valid.value):
            assert not self.pending or self.pending[0][0] > cycle, f"{self.name}: set due at {self.pending[0][0]} missing"
            return
        assert self.pending, f"{self.name}: output with no set in flight"
        due, stimulus = self.pending.pop(0)
        assert due == cycle, f"{self.name}: set left at clock {cycle}, expected {due}"
        result = unpack(self.out_data.value.to_unsigned(), self.count, self.key_width, self.tag_width, self.signed)
        check(self.name, stimulus, result)
        self.checked += 1

    def draw(self, spread):
        if not self.merger:
            return draw_set(self.name, spread)
        kept = sorted(draw_set(self.name, spread), key=lambda elem: elem[0], reverse=True)
        new = sorted(draw_set(self.name, spread), key=lambda elem: elem[0], reverse=True)
        return (kept, new)


async def start_clock(dut):
    # A falling reset before the first clock edge, so that no flop is sampled with its random start value
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())


async def reset(dut, networks):
    for network in networks:
        network.in_valid.value = 0
        network.pending.clear()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


async def run(dut, sets, spread, valid_rate=0.8):
    networks = [Network(dut, name) for name in NETWORKS]
    await start_clock(dut)
    await reset(dut, networks)
    drawn = 0
    cycle = 0
    while drawn < sets or any(network.pending for network in networks):
        for network in networks:
            stimulus = None
            if drawn < sets and network.ready(cycle) and random.random() < valid_rate:
                stimulus = network.draw(spread)
            network.drive(cycle, stimulus)
        drawn += 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        for network in networks:
            network.sample(cycle)
        await Timer(1, unit="ps")
    for network in networks:
        floor = sets // network.spacing // 2
        assert network.checked > floor, f"{network.name}: only {network.checked} sets checked"
    return networks


@cocotb.test()
async def test_random_keys(dut):
    """Full-range keys, nearly all distinct, a set on most clocks"""
    await run(dut, 600, None)


@cocotb.test()
async def test_many_ties(dut):
    """Keys from a range of eight values, so most sets carry equal keys"""
    await run(dut, 600, 7)


@cocotb.test()
async def test_back_to_back(dut):
    """A new set on every clock that the network can take one"""
    await run(dut, 300, None, valid_rate=1.0)


@cocotb.test()
async def test_extreme_keys(dut):
    """All equal, all at the limits, and already sorted or reversed sets"""
    networks = [Network(dut, name) for name in NETWORKS]
    await start_clock(dut)
    await reset(dut, networks)
    cycle = 0
    shapes = {network.name: 0 for network in networks}
    while any(shape < 8 for shape in shapes.values()):
        for network in networks:
            shape = shapes[network.name]
            if shape == 8 or not network.ready(cycle):
                network.drive(cycle, None)
                continue
            shapes[network.name] += 1
            count, key_width = network.count, network.key_width
            low = -(1 << (key_width - 1)) if network.signed else 0
            high = (1 << (key_width - 1)) - 1 if network.signed else (1 << key_width) - 1
            if shape == 0:
                keys = [low] * count
            elif shape == 1:
                keys = [high] * count
            elif shape == 2:
                keys = [random.choice((low, high)) for _ in range(count)]
            elif shape == 3:
                keys = sorted(draw_keys(count, key_width, network.signed, None))
            elif shape == 4:
                keys = sorted(draw_keys(count, key_width, network.signed, None), reverse=True)
            elif shape == 5:
                keys = [low + index for index in range(count)]
            elif shape == 6:
                keys = [high - index for index in range(count)]
            else:
                keys = [0] * count
            elements = [(key, random.getrandbits(network.tag_width)) for key in keys]
            if network.merger:
                other = sorted(network.draw(None)[1], key=lambda elem: elem[0], reverse=True)
                elements = sorted(elements, key=lambda elem: elem[0], reverse=True)
                stimulus = (elements, other) if shape % 2 else (other, elements)
            else:
                stimulus = elements
            network.drive(cycle, stimulus)
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        for network in networks:
            network.sample(cycle)
        await Timer(1, unit="ps")
    for network in networks:
        network.drive(cycle, None)
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycle += 1
        for network in networks:
            network.sample(cycle)
        await Timer(1, unit="ps")
    for network in networks:
        assert network.checked == 8, f"{network.name}: {network.checked} of 8 sets checked"


@cocotb.test()
async def test_reset_in_flight(dut):
    """Sets in flight at a reset never come out, and a set right after reset does"""
    networks = [Network(dut, name) for name in NETWORKS]
    await start_clock(dut)
    await reset(dut, networks)
    for network in networks:
        network.drive(0, network.draw(None))
    await RisingEdge(dut.clk)
    for network in networks:
        network.drive(1, network.draw(None) if network.ready(1) else None)
    await RisingEdge(dut.clk)
    for network in networks:
        network.in_valid.value = 0
    dut.rst_n.value = 0
    for _ in range(25):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for network in networks:
            assert not int(network.out_valid.value), f"{network.name}: output during reset"
        await Timer(1, unit="ps")
    dut.rst_n.value = 1
    for network in networks:
        network.pending.clear()
        network.free_at = 0
        network.drive(0, network.draw(None))
    cycle = 0
    await RisingEdge(dut.clk)
    for network in networks:
        network.drive(1, None)
    while cycle < 20:
        await ReadOnly()
        cycle += 1
        for network in networks:
            network.sample(cycle)
        await RisingEdge(dut.clk)
    for network in networks:
        assert network.checked == 1, f"{network.name}: {network.checked} sets after reset"
