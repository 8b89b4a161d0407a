"""Cross-beam coincidence unit, directed cases worked out from the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer, with_timeout
from mfb_model import records as layout

WATCHDOG_CYCLES = 40000
PERIOD_NS = 10

MODE_OFF, MODE_FLAG, MODE_DROP = 0, 1, 2

# Coincidence fields of the interface specification's record tables
HEADER_COUNT = (64, 8)
HEADER_PARTIAL = (132, 1)
HEADER_FLAGGED = (136, 8)
HEADER_REMOVED = (144, 8)
RECORD_MASK = (224, 8)
RECORD_FLAG = (232, 1)


def field(record, position):
    lsb, width = position
    return (record >> lsb) & ((1 << width) - 1)


def with_field(record, position, value):
    lsb, width = position
    mask = ((1 << width) - 1) << lsb
    return (record & ~mask) | ((value << lsb) & mask)


def header(index, beam, count, bank=0, flush=0):
    return layout.header_record(index=index, beam=beam, count=count, bank=bank, flush=flush,
                                closed=count + 3, discarded=1, forced=0)


def candidate(time, lo, hi, beam, snr=0x1800, extra=0):
    """A record with integer time 'time' and member trials lo..hi; extra varies the other fields."""
    return layout.candidate_record(toa_int=time, toa_frac=extra & 15, snr=snr, trial=lo, beam=beam,
                                   trial_lo=lo, trial_hi=hi, members=extra + 1, span=extra)


def make_list(index, beam, records, bank=0, flush=0):
    return [header(index, beam, len(records), bank, flush)] + records


def judged(lst, masks, beams_needed, drop, partial=0):
    """The list as the ring writer must see it, given each record's final mask."""
    flags = [int(bin(mask).count("1") >= beams_needed) for mask in masks]
    flagged = sum(flags)
    kept = []
    for record, mask, flag in zip(lst[1:], masks, flags):
        if drop and flag:
            continue
        kept.append(with_field(with_field(record, RECORD_MASK, mask), RECORD_FLAG, flag))
    head = with_field(lst[0], HEADER_COUNT, len(kept))
    head = with_field(head, HEADER_PARTIAL, partial)
    head = with_field(head, HEADER_FLAGGED, flagged)
    head = with_field(head, HEADER_REMOVED, flagged if drop else 0)
    return [head] + kept


class CoinBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lists = []
        self.partial_list = []
        self.triggers = []
        self.counts = {"flag": 0, "drop": 0, "partial": 0}
        self.beams = len(dut.active)
        self.topk = len(dut.u_pass.pass_hit)
        self.block = 1024 if self.beams == 8 else 256
        self.records = 2 * self.beams * (self.topk + 1)

    async def start(self, mode, veto=0, time=16, trial=2, beams_needed=1, active=2):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.regs_coin_mode.value = mode
        dut.regs_coin_veto.value = veto
        dut.regs_coin_time.value = time
        dut.regs_coin_trial.value = trial
        dut.regs_coin_beams.value = beams_needed
        dut.regs_active_beams.value = active
        dut.regs_idle.value = 1
        dut.regs_coin_drain.value = 0
        dut.topk_lst_valid.value = 0
        dut.topk_lst_rec.value = 0
        dut.topk_lst_first.value = 0
        dut.topk_lst_last.value = 0
        dut.coin_lst_ready.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 3)
        dut.regs_idle.value = 0
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.coin_lst_valid.value and dut.coin_lst_ready.value:
                record = int(dut.coin_lst_rec.value)
                if dut.coin_lst_first.value:
                    assert not self.partial_list, "list started inside another list"
                self.partial_list.append(record)
                if dut.coin_lst_last.value:
                    self.lists.append(self.partial_list)
                    self.partial_list = []
            if dut.coin_trg_valid.value:
                self.triggers.append((int(dut.coin_trg_rec.value), int(dut.coin_trg_bank.value),
                                      int(dut.coin_trg_veto.value)))
            self.counts["flag"] += int(dut.coin_cnt_flag.value)
            self.counts["drop"] += int(dut.coin_cnt_drop.value)
            self.counts["partial"] += int(dut.coin_cnt_partial.value)
            dut.coin_lst_ready.value = int(self.rng.random() < 0.7)

    async def send(self, records):
        dut = self.dut
        for number, record in enumerate(records):
            dut.topk_lst_valid.value = 1
            dut.topk_lst_rec.value = record
            dut.topk_lst_first.value = int(number == 0)
            dut.topk_lst_last.value = int(number == len(records) - 1)
            await RisingEdge(dut.clk)
            while not dut.topk_lst_ready.value:
                await RisingEdge(dut.clk)
        dut.topk_lst_valid.value = 0
        dut.topk_lst_first.value = 0
        dut.topk_lst_last.value = 0

    async def settle(self, cycles=None):
        """Wait until the compare registers are free again and the sequence has gone idle."""
        dut = self.dut

        async def quiet():
            await RisingEdge(dut.clk)
            while not (dut.topk_lst_ready.value and int(dut.coin_state.value) == 0):
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, cycles or 200)
        await with_timeout(quiet(), WATCHDOG_CYCLES * PERIOD_NS, "ns")

    async def wait_idle(self):
        dut = self.dut

        async def idle():
            await RisingEdge(dut.clk)
            while not dut.coin_idle.value:
                await RisingEdge(dut.clk)
        await with_timeout(idle(), WATCHDOG_CYCLES * PERIOD_NS, "ns")
        await ClockCycles(dut.clk, 2)


def trigger_of(record, bank, veto):
    return (record & ((1 << 128) - 1), bank, veto)


def pair_lists(bench):
    """Two beams of one block set: r0 coincides with s0 and s3, s1 misses on trials, s2 on time."""
    list_a = make_list(0, 0, [candidate(1000, 5, 7, 0, extra=1), candidate(5000, 0, 0, 0, extra=2)])
    list_b = make_list(0, 1, [
        candidate(1010, 9, 10, 1, extra=3),
        candidate(1000, 12, 13, 1, extra=4),
        candidate(1017, 5, 5, 1, extra=5),
        candidate(984, 3, 3, 1, extra=6),
    ], bank=1)
    return list_a, list_b


@cocotb.test()
async def outputs_quiet_from_power_up_through_reset(dut):
    """From power-up, no counter event, list beat or trigger leaves in reset or in the clocks after it.

    This case must stay the first of the module, because only the first one starts from power-up.
    """
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.regs_coin_mode.value = MODE_FLAG
    dut.regs_coin_veto.value = 1
    dut.regs_coin_time.value = 16
    dut.regs_coin_trial.value = 2
    dut.regs_coin_beams.value = 1
    dut.regs_active_beams.value = 2
    dut.regs_idle.value = 1
    dut.regs_coin_drain.value = 0
    dut.topk_lst_valid.value = 0
    dut.topk_lst_rec.value = 0
    dut.topk_lst_first.value = 0
    dut.topk_lst_last.value = 0
    dut.coin_lst_ready.value = 1

    # The first edge in reset loads the reset values, so the check starts after it. Any counter
    # event seen here would move a counter that the specification starts at zero.
    await RisingEdge(dut.clk)
    for cycle in range(10):
        await FallingEdge(dut.clk)
        if cycle == 4:
            dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await ReadOnly()
        events = (int(dut.coin_cnt_flag.value), int(dut.coin_cnt_drop.value), int(dut.coin_cnt_partial.value))
        assert events == (0, 0, 0), f"counter events {events} {cycle} clocks into the check"
        assert not dut.coin_lst_valid.value and not dut.coin_trg_valid.value, f"output {cycle} clocks in"


@cocotb.test()
async def mode_off_passes_lists_unchanged(dut):
    """With the mode off every record leaves bit for bit, in order, with no trigger or count."""
    bench = CoinBench(dut, seed=3)
    await bench.start(MODE_OFF)
    rng = random.Random(5)
    sent = []
    for number in range(12):
        count = rng.randint(0, bench.topk)
        lst = [rng.getrandbits(256) for _ in range(count + 1)]
        sent.append(lst)
        await bench.send(lst)
        if rng.random() < 0.3:
            await ClockCycles(dut.clk, rng.randint(1, 5))
    await bench.wait_idle()
    assert bench.lists == sent
    assert bench.triggers == []
    assert bench.counts == {"flag": 0, "drop": 0, "partial": 0}


async def run_pair(dut, mode):
    bench = CoinBench(dut, seed=7)
    await bench.start(mode)
    list_a, list_b = pair_lists(bench)
    await bench.send(list_a)
    await bench.settle()
    assert bench.lists == [], "list of beam 0 left before beam 1 delivered its set"
    await bench.send(list_b)
    await bench.settle()
    await bench.wait_idle()
    drop = mode == MODE_DROP
    expect_a = judged(list_a, [0b10, 0b00], 1, drop)
    expect_b = judged(list_b, [0b01, 0b00, 0b00, 0b01], 1, drop)
    assert bench.lists == [expect_a, expect_b]
    expect_triggers = [trigger_of(record, 0, 0) for record in list_a[1:]] + \
        [trigger_of(record, 1, 0) for record in list_b[1:]]
    assert bench.triggers == expect_triggers
    assert bench.counts == {"flag": 3, "drop": 3 if drop else 0, "partial": 0}
    return bench


@cocotb.test()
async def flag_mode_marks_coinciding_records(dut):
    """Records seen in both beams get the other beam's bit and the flag, lists are written whole."""
    await run_pair(dut, MODE_FLAG)


@cocotb.test()
async def drop_mode_removes_flagged_records(dut):
    """Flagged records leave the list, the header counts them, and an emptied list is still written."""
    bench = await run_pair(dut, MODE_DROP)

    # The next set: t0 meets s0 of the judged list of beam 1, so only t0 is flagged, and the
    # list of beam 0 is left with no record. The judged list of beam 1 keeps its mask.
    list_c = make_list(bench.block, 0, [candidate(1005, 8, 8, 0, extra=7)])
    list_d = make_list(bench.block, 1, [])
    await bench.send(list_c)
    await bench.settle()
    assert len(bench.lists) == 2
    await bench.send(list_d)
    await bench.settle()
    await bench.wait_idle()
    assert bench.lists[2:] == [judged(list_c, [0b10], 1, True), judged(list_d, [], 1, True)]
    assert field(bench.lists[2][0], HEADER_COUNT) == 0 and len(bench.lists[2]) == 1
    assert bench.counts == {"flag": 4, "drop": 4, "partial": 0}


@cocotb.test()
async def veto_follows_the_mask_at_pass_end(dut):
    """The beam that closes first triggers; the later coinciding record is vetoed, the other not."""
    bench = CoinBench(dut, seed=9)
    await bench.start(MODE_FLAG, veto=1)
    list_a, list_b = pair_lists(bench)
    await bench.send(list_a)
    await bench.settle()
    await bench.send(list_b)
    await bench.settle()
    await bench.wait_idle()
    vetoes = [trigger[2] for trigger in bench.triggers]
    assert vetoes == [0, 0, 1, 0, 0, 1]
    assert [trigger[1] for trigger in bench.triggers] == [0, 0, 1, 1, 1, 1]


@cocotb.test()
async def stopped_beam_forces_partial_judgement(dut):
    """With beam 1 silent after its first set, beam 0's lists are judged partial once the store is full."""
    bench = CoinBench(dut, seed=11)
    await bench.start(MODE_FLAG)
    size = bench.topk + 1
    fit = bench.records // size

    # Beam 1 delivers set 0 and stops. Set 0 of beam 0 is judged with its rule held.
    first_b = make_list(0, 1, [candidate(90000 + n, 0, 0, 1, extra=n) for n in range(bench.topk)])
    await bench.send(first_b)
    await bench.settle()
    sent = []
    for number in range(fit + 3):
        lst = make_list(number * bench.block, 0,
                        [candidate(number * 4000 + 100 * n, 1, 1, 0, extra=n) for n in range(bench.topk)])
        sent.append(lst)
        await bench.send(lst)
        await bench.settle()

    # Sets 1 to fit fill the store; each later arrival forces out the oldest waiting list
    zero = [0] * bench.topk
    expect = [judged(first_b, zero, 1, False), judged(sent[0], zero, 1, False)]
    expect += [judged(lst, zero, 1, False, partial=1) for lst in sent[1:3]]
    assert bench.lists == expect
    assert bench.counts["partial"] == 2

    # The drain judges the rest in arrival order, all partial
    dut.regs_coin_drain.value = 1
    await bench.wait_idle()
    dut.regs_coin_drain.value = 0
    expect += [judged(lst, zero, 1, False, partial=1) for lst in sent[3:]]
    assert bench.lists == expect
    assert bench.counts["partial"] == len(sent) - 1


@cocotb.test()
async def drain_judges_waiting_and_flush_lists(dut):
    """At the drain a waiting list is judged partial, and a flush list right after its own pass."""
    bench = CoinBench(dut, seed=13)
    await bench.start(MODE_FLAG)
    list_a = make_list(0, 0, [candidate(700, 2, 4, 0, extra=1)])
    await bench.send(list_a)
    await bench.settle()
    assert bench.lists == []
    dut.regs_coin_drain.value = 1
    await bench.settle()
    flush = make_list(0, 0, [candidate(900, 2, 4, 0, extra=2)], flush=1)
    await bench.send(flush)
    await bench.wait_idle()
    dut.regs_coin_drain.value = 0
    assert bench.lists == [judged(list_a, [0], 1, False, partial=1),
                           judged(flush, [0], 1, False, partial=1)]
    assert bench.counts == {"flag": 0, "drop": 0, "partial": 2}


@cocotb.test()
async def single_active_beam_judges_each_list_at_once(dut):
    """With one active beam the rule is empty and every list is judged after its own pass."""
    bench = CoinBench(dut, seed=15)
    await bench.start(MODE_FLAG, active=1)
    list_a = make_list(0, 0, [candidate(300, 1, 2, 0, extra=1)])
    await bench.send(list_a)
    await bench.settle()
    await bench.wait_idle()
    assert bench.lists == [judged(list_a, [0], 1, False)]
    assert bench.counts["partial"] == 0


@cocotb.test()
async def idle_clears_keys_and_latest_indices(dut):
    """After idle a record equal to an old key's finds no partner, and waits for the other beam again."""
    bench = CoinBench(dut, seed=17)
    await bench.start(MODE_FLAG)
    list_a, list_b = pair_lists(bench)
    await bench.send(list_a)
    await bench.settle()
    await bench.send(list_b)
    await bench.settle()
    await bench.wait_idle()
    assert len(bench.lists) == 2

    dut.regs_idle.value = 1
    await ClockCycles(dut.clk, 4)
    dut.regs_idle.value = 0

    # Without the clear, c0 would meet r0 and list C would be judged at once (beam 0 at set 0)
    list_c = make_list(0, 1, [candidate(1000, 5, 7, 1, extra=8)])
    await bench.send(list_c)
    await bench.settle()
    assert len(bench.lists) == 2, "list judged against a latest index from before idle"
    list_d = make_list(0, 0, [candidate(7000, 1, 1, 0, extra=9)])
    await bench.send(list_d)
    await bench.settle()
    await bench.wait_idle()
    assert bench.lists[2:] == [judged(list_c, [0], 1, False), judged(list_d, [0], 1, False)]


@cocotb.test()
async def window_across_a_32_bit_boundary(dut):
    """Set indices on both sides of 2^32: 3/4 block apart they coincide both ways round, 5/4 apart not."""
    bench = CoinBench(dut, seed=19)
    await bench.start(MODE_FLAG)
    edge = 1 << 32
    block = bench.block
    list_b = make_list(edge + block // 2, 1, [candidate(5000, 3, 3, 1, extra=1)])
    list_a = make_list(edge - block // 4, 0, [candidate(5000, 3, 3, 0, extra=2)])
    list_c = make_list(edge + block, 1, [candidate(5000, 3, 3, 1, extra=3)])
    list_d = make_list(edge + block, 0, [])
    for lst in (list_b, list_a, list_c):
        await bench.send(lst)
        await bench.settle()
    assert bench.lists == [], "a list left before beam 0 reached its set index"
    await bench.send(list_d)
    await bench.settle()
    await bench.wait_idle()
    assert bench.lists == [judged(list_b, [0b01], 1, False), judged(list_a, [0b10], 1, False),
                           judged(list_c, [0b00], 1, False), judged(list_d, [], 1, False)]


@cocotb.test()
async def list_limit_forces_partial_judgement(dut):
    """Empty lists of one beam fill the list limit long before the record limit, and then force the oldest out."""
    bench = CoinBench(dut, seed=21)
    await bench.start(MODE_DROP)
    limit = 4 * bench.beams
    sent = [make_list(number * bench.block, 0, []) for number in range(limit + 2)]
    for lst in sent:
        await bench.send(lst)
        await bench.settle()
    assert bench.lists == [judged(lst, [], 1, True, partial=1) for lst in sent[:2]]
    dut.regs_coin_drain.value = 1
    await bench.wait_idle()
    assert bench.lists == [judged(lst, [], 1, True, partial=1) for lst in sent]
    assert bench.counts == {"flag": 0, "drop": 0, "partial": len(sent)}


@cocotb.test()
async def reset_in_mid_traffic_then_first_cycle(dut):
    """A reset with lists held and one arriving empties the stage; a list offered as it ends starts afresh."""
    bench = CoinBench(dut, seed=23)
    await bench.start(MODE_FLAG)
    list_a = make_list(0, 0, [candidate(1000, 5, 7, 0, extra=1)])
    await bench.send(list_a)
    await bench.settle()
    list_b = make_list(0, 0, [candidate(1200, 5, 7, 0, extra=2), candidate(1300, 5, 7, 0, extra=3)])
    dut.topk_lst_valid.value = 1
    dut.topk_lst_rec.value = list_b[0]
    dut.topk_lst_first.value = 1
    dut.topk_lst_last.value = 0
    await RisingEdge(dut.clk)
    dut.topk_lst_rec.value = list_b[1]
    dut.topk_lst_first.value = 0
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.topk_lst_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert not dut.topk_lst_ready.value and not dut.coin_lst_valid.value and not dut.coin_trg_valid.value
    bench.lists.clear()
    bench.partial_list.clear()
    bench.triggers.clear()

    # The first list after the reset is offered in the clock in which the reset ends
    list_c = make_list(0, 1, [candidate(1000, 5, 7, 1, extra=4)])
    dut.rst_n.value = 1
    await bench.send(list_c)
    await bench.settle()
    assert bench.lists == [], "list judged against a latest index from before the reset"
    list_d = make_list(0, 0, [candidate(4000, 5, 7, 0, extra=5)])
    await bench.send(list_d)
    await bench.settle()
    await bench.wait_idle()
    assert bench.lists == [judged(list_c, [0], 1, False), judged(list_d, [0], 1, False)]
    assert bench.triggers == [trigger_of(list_c[1], 0, 0), trigger_of(list_d[1], 0, 0)]

