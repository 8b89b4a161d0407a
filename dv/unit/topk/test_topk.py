"""Top-K unit tests: lists against a stable sort by S/N in arrival order, with backpressure"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from mfb_model.records import (CANDIDATE_FIELDS, HEADER_FIELDS, candidate_record, decode_candidate,
                               field_width, header_record, replace, unused_bits)

SEND_LIMIT = 2000

KEY_FIELDS = {"toa_int", "toa_frac", "snr", "trial", "level", "template", "type"}


def candidate(snr, toa, trial, level, template):
    """A candidate record with the named fields set and the others random, unused bits included, which top-K
    must pass through untouched"""
    values = {name: random.getrandbits(width) for name, _, width, _ in CANDIDATE_FIELDS if name not in KEY_FIELDS}
    record = candidate_record(toa=toa, snr=snr, trial=trial, level=level, template=template, **values)
    return record | (random.getrandbits(256) & unused_bits(CANDIDATE_FIELDS))


def snr(record):
    return decode_candidate(record)["snr"]


def header_template():
    values = {name: random.getrandbits(width) for name, _, width, _ in HEADER_FIELDS
              if name not in ("count", "discarded", "type")}
    return header_record(**values) | (random.getrandbits(256) & unused_bits(HEADER_FIELDS))


def expected_list(header, records, k):
    """Higher S/N first, and clusters of equal S/N in the order they arrived"""
    kept = sorted(records, key=lambda record: -snr(record))[:k]
    discarded = min(len(records) - len(kept), (1 << field_width(HEADER_FIELDS, "discarded")) - 1)
    head = replace(HEADER_FIELDS, header, count=len(kept), discarded=discarded)
    return [head] + kept, len(records) - len(kept)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        # The store holds two lists, so its address width gives K
        self.k = (1 << len(dut.u_store.ram_raddr)) // 2
        self.lists = []
        self.discards = 0
        self.ready_rate = 1.0

    async def start(self):
        # A falling reset before the first clock edge, so that no flop is sampled with its random start value
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.clus_out_valid.value = 0
        self.dut.topk_lst_ready.value = 0
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        cocotb.start_soon(self.receiver())

    async def receiver(self):
        """Samples at the falling edge what the next rising edge will transfer"""
        self.current = None
        while True:
            await FallingEdge(self.dut.clk)
            self.dut.topk_lst_ready.value = int(random.random() < self.ready_rate)
            await ReadOnly()
            self.discards += int(self.dut.topk_cnt_discard.value)
            if int(self.dut.topk_lst_valid.value) and int(self.dut.topk_lst_ready.value):
                record = int(self.dut.topk_lst_rec.value)
                first = int(self.dut.topk_lst_first.value)
                last = int(self.dut.topk_lst_last.value)
                if first:
                    assert self.current is None, "a list started inside another"
                    self.current = []
                assert self.current is not None, "a record outside a list"
                self.current.append(record)
                if last:
                    self.lists.append(self.current)
                    self.current = None

    async def send(self, record, end, gap_rate):
        await FallingEdge(self.dut.clk)
        while random.random() < gap_rate:
            self.dut.clus_out_valid.value = 0
            await FallingEdge(self.dut.clk)
        self.dut.clus_out_valid.value = 1
        self.dut.clus_out_rec.value = record
        self.dut.clus_out_end.value = int(end)

        # cycle watchdog: top-K never holds its input this long
        for _ in range(SEND_LIMIT):
            await ReadOnly()
            taken = int(self.dut.clus_out_ready.value)
            await RisingEdge(self.dut.clk)
            if taken:
                break
            await FallingEdge(self.dut.clk)
        assert taken, f"top-K refused a record for {SEND_LIMIT} clocks"
        self.dut.clus_out_valid.value = 0

    async def run_sets(self, sets, gap_rate=0.0, ready_rate=1.0):
        self.ready_rate = ready_rate
        expected = []
        dropped = 0
        for records in sets:
            header = header_template()
            for record in records:
                await self.send(record, False, gap_rate)
            await self.send(header, True, gap_rate)
            want, lost = expected_list(header, records, self.k)
            expected.append(want)
            dropped += lost
        for _ in range(2000):
            if len(self.lists) == len(expected):
                break
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 5)
        assert len(self.lists) == len(expected), f"{len(self.lists)} lists out of {len(expected)}"
        for number, (got, want) in enumerate(zip(self.lists, expected)):
            assert len(got) == len(want), f"list {number}: {len(got)} records, expected {len(want)}"
            assert got[0] == want[0], f"list {number}: header {got[0]:#x} expected {want[0]:#x}"
            for index, (record, reference) in enumerate(zip(got[1:], want[1:])):
                assert record == reference, (
                    f"list {number} record {index}: {decode_candidate(record)} expected {decode_candidate(reference)}")
        assert self.discards == dropped, f"{self.discards} discards counted, expected {dropped}"
        assert int(self.dut.topk_idle.value), "top-K not idle after its lists"


def random_records(count, snr_range=(100, 20000)):
    return [candidate(random.randint(*snr_range), random.getrandbits(68), random.getrandbits(10),
                      random.getrandbits(3), random.getrandbits(3)) for _ in range(count)]


async def setup(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_random_sets(dut):
    """Sets from empty to several groups, random order"""
    bench = await setup(dut)
    sizes = [0, 1, bench.k - 1, bench.k, bench.k + 1, 3 * bench.k + 2, 5, 2 * bench.k]
    await bench.run_sets([random_records(size) for size in sizes], gap_rate=0.2)


@cocotb.test()
async def test_tie_breaks(dut):
    """Equal S/N kept in arrival order, whatever the other fields, identical records included"""
    bench = await setup(dut)
    sets = []
    for _ in range(4):
        records = []
        for _ in range(3 * bench.k):
            records.append(candidate(random.choice((500, 501)), random.choice((1000, 1001)),
                                     random.choice((7, 8)), random.choice((1, 2)), random.randrange(8)))
        records += [records[0]] * 2
        sets.append(records)
    await bench.run_sets(sets)


@cocotb.test()
async def test_one_snr(dut):
    """Every cluster of a set at one S/N, so the list is the first K to arrive"""
    bench = await setup(dut)
    sets = []
    for size in (bench.k, bench.k + 1, 2 * bench.k + 3, 4 * bench.k):
        sets.append([candidate(700, random.getrandbits(68), random.getrandbits(10), random.getrandbits(3),
                               random.getrandbits(3)) for _ in range(size)])
    await bench.run_sets(sets, gap_rate=0.1)


@cocotb.test()
async def test_rising_snr(dut):
    """S/N rising through the set with ties in pairs, so every group displaces the kept list"""
    bench = await setup(dut)
    records = [candidate(100 + number // 2, random.getrandbits(68), 0, 0, 0) for number in range(3 * bench.k)]
    await bench.run_sets([records, list(reversed(records))])


@cocotb.test()
async def test_backpressure(dut):
    """The list receiver stalls often, the sets follow each other at once"""
    bench = await setup(dut)
    sets = [random_records(random.randrange(0, 3 * bench.k)) for _ in range(6)]
    await bench.run_sets(sets, gap_rate=0.0, ready_rate=0.3)


@cocotb.test()
async def test_negative_and_extreme_snr(dut):
    """S/N at the signed limits and the ToA at its wrap point"""
    bench = await setup(dut)
    records = [candidate(-(1 << 19), 0, 0, 0, 0), candidate((1 << 19) - 1, (1 << 68) - 1, 1023, 7, 7),
               candidate(0, 1 << 67, 512, 3, 3), candidate(-1, 5, 5, 5, 5)]
    records += random_records(2 * bench.k, (-(1 << 19), (1 << 19) - 1))
    await bench.run_sets([records, records[:3]])


async def reset_now(bench):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.clus_out_valid.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert not int(dut.topk_lst_valid.value), "list output during reset"
        assert not int(dut.clus_out_ready.value), "input taken during reset"
    bench.lists.clear()
    bench.current = None
    bench.discards = 0
    bench.ready_rate = 1.0
    dut.rst_n.value = 1


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with a list half sent, then with a group half collected, each followed by a set from the first
    clock after reset"""
    bench = await setup(dut)
    bench.ready_rate = 0.1
    for record in random_records(bench.k + 1):
        await bench.send(record, False, 0.0)
    await bench.send(header_template(), True, 0.0)
    for _ in range(200):
        if bench.current:
            break
        await RisingEdge(dut.clk)
    assert bench.current, "the list never started"
    await reset_now(bench)
    await bench.run_sets([random_records(bench.k + 1), []])

    bench.lists.clear()
    bench.discards = 0
    for record in random_records(bench.k // 2):
        await bench.send(record, False, 0.0)
    await reset_now(bench)
    await bench.run_sets([random_records(2), random_records(3 * bench.k)])


@cocotb.test()
async def test_open_set_is_idle(dut):
    """Clusters of a set whose header has not come leave top-K idle between groups, but never while it merges or
    sends, so that a drain can reach the flush that closes the set"""
    bench = await setup(dut)
    busy_seen = []

    async def watch_busy():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.clus_out_valid.value) and not int(dut.clus_out_ready.value):
                assert not int(dut.topk_idle.value), "idle while refusing a record"
                busy_seen.append(True)
            if int(dut.topk_lst_valid.value):
                assert not int(dut.topk_idle.value), "idle with a list record on the output"

    watcher = cocotb.start_soon(watch_busy())
    for records in (random_records(bench.k // 2), random_records(2 * bench.k + 1)):
        bench.lists.clear()
        bench.discards = 0
        for record in records:
            await bench.send(record, False, 0.0)
        await ClockCycles(dut.clk, 40)
        assert int(dut.topk_idle.value), f"not idle holding {len(records)} clusters of the open set"
        assert not bench.lists, "a list left before its header"

        # The header closes the set with every cluster held
        header = header_template()
        await bench.send(header, True, 0.0)
        want, lost = expected_list(header, records, bench.k)
        for _ in range(2000):
            if bench.lists:
                break
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 5)
        assert bench.lists == [want], f"list {bench.lists} expected {want}"
        assert bench.discards == lost, f"{bench.discards} discards counted, expected {lost}"
        assert int(dut.topk_idle.value), "not idle after the list"
    watcher.kill()
    assert busy_seen, "top-K never merged a group, so the case was not reached"
