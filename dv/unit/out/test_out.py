"""Ring writer and trigger stream of mfb_out, checked against the ring and trigger rules."""

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiRamWrite, AxiStreamBus, AxiStreamSink, AxiWriteBus
from mfb_model import records as layout

RING_BASE = 0x10000
RECORD_BYTES = 32
INDEX_BITS = 20
WRAP = 1 << INDEX_BITS
WATCHDOG_CYCLES = 20000


def header(count, bank, flush=False, index=0, beam=0):
    return layout.header_record(count=count, bank=bank, flush=int(flush), index=index, beam=beam)


def candidate(rng, snr):
    """A candidate record with the given S/N and every other bit random, unused ones included"""
    values = {name: rng.getrandbits(width) for name, _, width, _ in layout.CANDIDATE_FIELDS
              if name not in ("snr", "type")}
    record = layout.candidate_record(snr=snr, **values)
    return record | (rng.getrandbits(256) & layout.unused_bits(layout.CANDIDATE_FIELDS))


def thresholds(trig):
    det, link, clipk, shift, floor = 0xA00, 16, 3, 3, 16
    return det | (trig & 0xFFFFF) << 20 | link << 40 | clipk << 56 | shift << 60 | floor << 64


def signed20(value):
    return value - (1 << 20) if value & (1 << 19) else value


def ring_fill(head, tail, size):
    distance = (head % WRAP) - (tail % WRAP)
    return distance + size if (head ^ tail) & WRAP else distance


def ring_advance(position, step, size):
    index = position % WRAP + step
    wrap = position & WRAP
    if index >= size:
        index -= size
        wrap ^= WRAP
    return wrap | index


class FailingRam(AxiRamWrite):
    """Memory that answers SLVERR for writes at the chosen addresses."""

    def __init__(self, *args, bad_addresses=(), **kwargs):
        super().__init__(*args, **kwargs)
        self.bad_addresses = set(bad_addresses)

    async def _write(self, address, data):
        if address - address % 16 in self.bad_addresses:
            raise ValueError("injected write error")
        await super()._write(address, data)


class OutBench:
    def __init__(self, dut, size, trig=(0, 0), bad_addresses=(), mode=0):
        self.dut = dut
        self.size = size
        self.trig = list(trig)
        self.mode = mode
        self.head = 0
        self.tail = 0
        self.events = {name: 0 for name in (
            "list", "list_drop", "cand_drop", "trig", "trig_drop", "trig_veto", "axi_err", "irq_list")}
        self.set_done = []
        self.ram = FailingRam(AxiWriteBus.from_prefix(dut, "m_axi_ring"), dut.clk, dut.rst_n,
                              reset_active_level=False, size=1 << 20, bad_addresses=bad_addresses)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_trig"), dut.clk, dut.rst_n,
                                  reset_active_level=False)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.regs_ring_base.value = RING_BASE
        dut.regs_ring_size.value = self.size
        dut.regs_ring_tail.value = 0
        dut.regs_ring_reset.value = 0
        dut.regs_thr_bank0.value = thresholds(self.trig[0])
        dut.regs_thr_bank1.value = thresholds(self.trig[1])
        dut.coin_lst_valid.value = 0
        dut.coin_lst_rec.value = 0
        dut.coin_lst_first.value = 0
        dut.coin_lst_last.value = 0
        dut.regs_coin_mode.value = self.mode
        dut.coin_trg_valid.value = 0
        dut.coin_trg_rec.value = 0
        dut.coin_trg_bank.value = 0
        dut.coin_trg_veto.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        await ClockCycles(dut.clk, 2)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.rst_n.value:
                continue
            self.events["list"] += int(dut.out_cnt_list.value)
            self.events["list_drop"] += int(dut.out_cnt_list_drop.value)
            self.events["cand_drop"] += int(dut.out_cnt_cand_drop.value)
            self.events["trig"] += int(dut.out_cnt_trig.value)
            self.events["trig_drop"] += int(dut.out_cnt_trig_drop.value)
            self.events["trig_veto"] += int(dut.out_cnt_trig_veto.value)
            self.events["axi_err"] += int(dut.out_cnt_axi_err.value)
            self.events["irq_list"] += int(dut.out_irq_list.value)
            if dut.out_set_done.value:
                self.set_done.append(int(dut.out_set_bank.value))

    async def send(self, records):
        dut = self.dut
        for number, record in enumerate(records):
            dut.coin_lst_valid.value = 1
            dut.coin_lst_rec.value = record
            dut.coin_lst_first.value = int(number == 0)
            dut.coin_lst_last.value = int(number == len(records) - 1)
            await RisingEdge(dut.clk)
            while not dut.coin_lst_ready.value:
                await RisingEdge(dut.clk)
        dut.coin_lst_valid.value = 0
        dut.coin_lst_first.value = 0
        dut.coin_lst_last.value = 0

    async def offer_triggers(self, offers, spacing=0):
        """Offer (record, bank, veto) triggers on the coincidence port, one a clock or spaced out."""
        dut = self.dut
        for record, bank, veto in offers:
            dut.coin_trg_valid.value = 1
            dut.coin_trg_rec.value = layout.trigger_frame(record)
            dut.coin_trg_bank.value = bank
            dut.coin_trg_veto.value = veto
            await RisingEdge(dut.clk)
            dut.coin_trg_valid.value = 0
            if spacing:
                await ClockCycles(dut.clk, spacing)
        dut.coin_trg_valid.value = 0
        dut.coin_trg_veto.value = 0

    async def received(self):
        frames = []
        while not self.sink.empty():
            frames.append(int.from_bytes(bytes((await self.sink.recv()).tdata), "little"))
        return frames

    async def wait_idle(self):
        async def idle():
            await RisingEdge(self.dut.clk)
            while not self.dut.out_idle.value:
                await RisingEdge(self.dut.clk)
        await with_timeout(idle(), WATCHDOG_CYCLES * 10, "ns")

    async def move_tail(self, position):
        self.tail = position
        self.dut.regs_ring_tail.value = position
        await ClockCycles(self.dut.clk, 2)

    def record_at(self, position):
        address = RING_BASE + RECORD_BYTES * (position % WRAP)
        return int.from_bytes(self.ram.read(address, RECORD_BYTES), "little")


def random_list(rng, bank, flush=False, most=6):
    count = rng.randint(0, most)
    candidates = [candidate(rng, rng.randint(-4000, 12000)) for _ in range(count)]
    return [header(count, bank, flush, index=rng.getrandbits(64), beam=rng.randrange(8))] + candidates


def expected_triggers(lst, trig):
    bank = layout.decode_header(lst[0])["bank"]
    return [layout.trigger_frame(record) for record in lst[1:]
            if layout.decode_candidate(record)["snr"] >= signed20(trig[bank] & 0xFFFFF)]


@cocotb.test()
async def lists_fill_wrap_and_drop(dut):
    """Lists land at the head and wrap, the head moves after the writes, and lists that do not fit are dropped."""
    rng = random.Random(11)
    bench = OutBench(dut, size=7, trig=(0x800, 0x2000))
    bench.ram.aw_channel.set_pause_generator(itertools.cycle([0, 1, 1, 0, 0]))
    bench.ram.w_channel.set_pause_generator(itertools.cycle([0, 0, 1]))
    bench.ram.b_channel.set_pause_generator(itertools.cycle([1, 0, 0, 0]))
    await bench.start()
    bench.ram.write(RING_BASE, bytes([0xEE]) * RECORD_BYTES * 8)

    written = dropped = dropped_candidates = 0
    triggers = []
    banks_done = []
    for number in range(24):
        bank = rng.randrange(2)
        flush = rng.random() < 0.2
        records = random_list(rng, bank, flush)
        before = bench.ram.read(RING_BASE, RECORD_BYTES * 7)
        fits = bench.size - ring_fill(bench.head, bench.tail, bench.size) >= len(records)

        await bench.send(records)
        await bench.wait_idle()

        if fits:
            for offset, record in enumerate(records):
                position = ring_advance(bench.head, offset, bench.size)
                assert bench.record_at(position) == record, f"list {number} record {offset}"
            bench.head = ring_advance(bench.head, len(records), bench.size)
            written += 1
        else:
            assert bench.ram.read(RING_BASE, RECORD_BYTES * 7) == before, f"dropped list {number} wrote"
            dropped += 1
            dropped_candidates += len(records) - 1
        assert int(dut.out_ring_head.value) == bench.head, f"head after list {number}"
        triggers += expected_triggers(records, bench.trig)
        if not flush:
            banks_done.append(bank)

        # Software frees part of the ring now and then
        if rng.random() < 0.5:
            fill = ring_fill(bench.head, bench.tail, bench.size)
            await bench.move_tail(ring_advance(bench.tail, rng.randint(0, fill), bench.size))

    received = []
    while not bench.sink.empty():
        frame = await bench.sink.recv()
        received.append(int.from_bytes(bytes(frame.tdata), "little"))

    dut._log.info("%d lists written, %d dropped, %d triggers", written, dropped, len(triggers))
    assert written > 5 and dropped > 3
    assert bench.events["list"] == written == bench.events["irq_list"]
    assert bench.events["list_drop"] == dropped
    assert bench.events["cand_drop"] == dropped_candidates
    assert bench.set_done == banks_done
    assert received == triggers
    assert bench.events["trig"] == len(triggers) and bench.events["trig_drop"] == 0
    assert bench.events["axi_err"] == 0


@cocotb.test()
async def full_ring_with_stalled_triggers(dut):
    """A full ring and a stalled trigger stream hold up neither each other nor the list input."""
    rng = random.Random(12)
    bench = OutBench(dut, size=4, trig=(0, 0))
    bench.sink.pause = True
    await bench.start()

    candidates = []
    lists = []
    for _ in range(8):
        count = rng.randint(3, 5)
        records = [header(count, rng.randrange(2))]
        records += [candidate(rng, rng.randint(-4000, 12000)) for _ in range(count)]
        lists.append(records)
        candidates += expected_triggers(records, bench.trig)

    async def send_all():
        for records in lists:
            await bench.send(records)
    await with_timeout(send_all(), WATCHDOG_CYCLES * 10, "ns")
    await ClockCycles(dut.clk, 50)

    # Nothing frees the ring, so lists fit only while the first records last
    free = bench.size
    written = 0
    for records in lists:
        if len(records) <= free:
            free -= len(records)
            written += 1
    assert written >= 1
    assert bench.events["list"] == written
    assert bench.events["list_drop"] == len(lists) - written
    assert len(candidates) > 16
    assert bench.events["trig_drop"] == len(candidates) - 16
    assert bench.events["trig"] == 0
    assert not dut.out_idle.value

    bench.sink.pause = False
    received = []
    for _ in range(16):
        frame = await with_timeout(bench.sink.recv(), WATCHDOG_CYCLES * 10, "ns")
        received.append(int.from_bytes(bytes(frame.tdata), "little"))
    await bench.wait_idle()
    assert received == candidates[:16]
    assert bench.events["trig"] == 16


@cocotb.test()
async def write_error_is_counted_and_head_moves(dut):
    """An error response is counted once and the list still counts as written."""
    rng = random.Random(13)
    bench = OutBench(dut, size=16, bad_addresses=[RING_BASE + 2 * RECORD_BYTES + 16])
    await bench.start()
    records = [header(3, 0)] + [candidate(rng, 50) for _ in range(3)]
    await bench.send(records)
    await bench.wait_idle()
    assert bench.events["axi_err"] == 1
    assert bench.events["list"] == 1
    assert int(dut.out_ring_head.value) == 4
    assert bench.record_at(3) == records[3]


@cocotb.test()
async def reset_in_mid_list_then_first_cycle(dut):
    """Reset abandons a list in flight, and a list offered in the first clock after reset is written."""
    rng = random.Random(14)
    bench = OutBench(dut, size=8, trig=(0, 0))
    bench.ram.w_channel.set_pause_generator(itertools.cycle([1, 1, 1, 0]))
    await bench.start()

    long_list = [header(6, 1)] + [candidate(rng, 10) for _ in range(6)]
    sender = cocotb.start_soon(bench.send(long_list))
    await ClockCycles(dut.clk, 7)
    sender.cancel()
    dut.rst_n.value = 0
    dut.coin_lst_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert not dut.m_axi_ring_awvalid.value and not dut.m_axi_ring_wvalid.value
        assert not dut.m_axis_trig_tvalid.value and not dut.coin_lst_ready.value
    bench.sink.clear()

    # Offered from the first clock after reset
    records = [header(2, 0)] + [candidate(rng, 20) for _ in range(2)]
    dut.rst_n.value = 1
    await bench.send(records)
    await bench.wait_idle()
    assert int(dut.out_ring_head.value) == 3
    for position, record in enumerate(records):
        assert bench.record_at(position) == record
    frames = []
    while not bench.sink.empty():
        frames.append(int.from_bytes(bytes((await bench.sink.recv()).tdata), "little"))
    assert frames == expected_triggers(records, bench.trig)


def trigger_offers(rng, count, trig, veto_rate=0.3):
    """Records spread around both banks' TRIG, with a bank and a veto bit each."""
    offers = []
    for _ in range(count):
        bank = rng.randrange(2)
        threshold = signed20(trig[bank] & 0xFFFFF)
        snr = threshold + rng.choice([-300, -1, 0, 1, 500])
        offers.append((candidate(rng, snr), bank, int(rng.random() < veto_rate)))
    return offers


def coin_expected(offers, trig):
    """Queued frames and vetoed count by the trigger rule with coincidence on."""
    queued, vetoed = [], 0
    for record, bank, veto in offers:
        if layout.decode_candidate(record)["snr"] < signed20(trig[bank] & 0xFFFFF):
            continue
        if veto:
            vetoed += 1
        else:
            queued.append(layout.trigger_frame(record))
    return queued, vetoed


@cocotb.test()
async def coin_triggers_follow_threshold_and_veto(dut):
    """With coincidence on, triggers come only from the trigger port, below TRIG is ignored and a veto is counted."""
    rng = random.Random(15)
    bench = OutBench(dut, size=32, trig=(0x800, 0x2000), mode=1)
    await bench.start()

    # A list with every record far above TRIG goes to the ring and queues nothing
    lists = [[header(3, bank)] + [candidate(rng, 0x7FFFF) for _ in range(3)] for bank in (0, 1)]
    offers = trigger_offers(rng, 48, bench.trig)
    queued, vetoed = coin_expected(offers, bench.trig)

    async def send_lists():
        for records in lists:
            await bench.send(records)

    sender = cocotb.start_soon(send_lists())
    await with_timeout(bench.offer_triggers(offers, spacing=2), WATCHDOG_CYCLES * 10, "ns")
    await with_timeout(sender, WATCHDOG_CYCLES * 10, "ns")
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)

    position = 0
    for records in lists:
        for record in records:
            assert bench.record_at(position) == record, f"ring record {position}"
            position += 1
    assert int(dut.out_ring_head.value) == position
    received = await bench.received()
    dut._log.info("%d offers, %d queued, %d vetoed", len(offers), len(queued), vetoed)
    assert len(queued) >= 8 and vetoed >= 4
    assert received == queued
    assert bench.events["trig"] == len(queued)
    assert bench.events["trig_veto"] == vetoed
    assert bench.events["trig_drop"] == 0
    assert bench.events["list"] == 2


@cocotb.test()
async def coin_triggers_drop_on_a_full_queue(dut):
    """A stalled stream fills the queue from the trigger port; the rest drop and count, vetoes stay apart."""
    rng = random.Random(16)
    bench = OutBench(dut, size=8, trig=(0x400, 0x400), mode=2)
    bench.sink.pause = True
    await bench.start()

    offers = trigger_offers(rng, 60, bench.trig, veto_rate=0.25)
    queued, vetoed = coin_expected(offers, bench.trig)
    await with_timeout(bench.offer_triggers(offers), WATCHDOG_CYCLES * 10, "ns")
    await ClockCycles(dut.clk, 4)
    assert len(queued) > 16 and vetoed > 0
    assert bench.events["trig_drop"] == len(queued) - 16
    assert bench.events["trig_veto"] == vetoed
    assert bench.events["trig"] == 0
    assert not dut.out_idle.value

    bench.sink.pause = False
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)
    assert await bench.received() == queued[:16]
    assert bench.events["trig"] == 16


@cocotb.test()
async def coin_port_ignored_with_coincidence_off(dut):
    """With coincidence off the trigger port queues and counts nothing, and list triggers are unchanged."""
    rng = random.Random(17)
    bench = OutBench(dut, size=16, trig=(0x800, 0x800), mode=0)
    await bench.start()

    records = [header(4, 0)] + [candidate(rng, snr) for snr in (0x900, 0x100, 0x800, 0x7FF)]
    offers = [(candidate(rng, 0x7FFFF), rng.randrange(2), veto) for veto in (0, 1, 0, 1, 0, 0)]
    sender = cocotb.start_soon(bench.send(records))
    await with_timeout(bench.offer_triggers(offers), WATCHDOG_CYCLES * 10, "ns")
    await with_timeout(sender, WATCHDOG_CYCLES * 10, "ns")
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)

    assert await bench.received() == [layout.trigger_frame(records[1]), layout.trigger_frame(records[3])]
    assert bench.events["trig"] == 2
    assert bench.events["trig_veto"] == 0 and bench.events["trig_drop"] == 0
    assert [bench.record_at(position) for position in range(5)] == records
