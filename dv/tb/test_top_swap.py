"""Bank swaps with the stream flowing, the pending swap against the ring writes, and enabling while draining."""

import cocotb

from mfb_bench import Bench
from mfb_driver import (COUNTERS, CTRL_CLEAR, CTRL_ENABLE, CTRL_SWAP, GD_BASE, RESP_OKAY, RESP_SLVERR,
                        STATUS_BANK, STATUS_ENABLED, STATUS_IDLE, STATUS_SWAP_PENDING, address_of)
from mfb_model import decode_header
from mfb_port_order import SWAP_SETTLE_CLOCKS
from mfb_scoreboard import TIMING_COUNTERS
from mfb_stimulus import Pulse, Traffic, directed_pulses

TRIALS = 8
BEATS_PER_BLOCK = 65
IRQ_IDLE = 1 << 5

# A swap is aimed from the beat this far ahead of a set's first header
AIM_BEATS = 8

# Threshold values, a coefficient scale in eighths and a group delay step for each bank load
BANK_CONFIGS = [
    ({"DET": 0x00A00, "TRIG": 0x01400, "LINK": 16}, 8, 0),
    ({"DET": 0x00C00, "TRIG": 0x01000, "LINK": 24}, 7, 16),
    ({"DET": 0x00900, "TRIG": 0x01200, "LINK": 12}, 6, 8),
    ({"DET": 0x00B00, "TRIG": 0x00E00, "LINK": 20}, 5, 24),
]


async def load_bank(bench, config):
    """Thresholds and coefficients of one config into the inactive bank, each write checked with the model."""
    thresholds, eighths, delay_step = config
    driver = bench.driver
    inactive = 1 - bench.model.bank
    await driver.load_thresholds(inactive, thresholds)
    coefficients = [[(value * eighths) // 8 for value in taps] for taps in bench.coefficients]
    await driver.load_coefficients(coefficients, [delay + delay_step for delay in bench.group_delays])
    return inactive


async def wait_swap_settled(bench, limit=100000):
    """Wait until the model, brought up to the ports, has no swap pending, and the settling clocks have passed."""
    env = bench.env
    for _ in range(0, limit, 16):
        bench.feed.sync(beats_before=env.cycle, lists_before=env.cycle - SWAP_SETTLE_CLOCKS)
        if not bench.model.swap_pending:
            await env.wait_cycles(SWAP_SETTLE_CLOCKS + 1)
            return
        await env.wait_cycles(16)
    raise AssertionError(f"the old bank's lists were not all written within {limit} cycles")


def set_starts(blocks, first_number):
    """Beat number of the first header of every block set, in stream order."""
    starts = {}
    number = first_number
    for block in blocks:
        starts.setdefault((block.beam, block.index), number)
        number += BEATS_PER_BLOCK
    return starts


def ring_list_bank(lists, beam, index):
    banks = [decode_header(records[0])["bank"] for records in lists
             if decode_header(records[0])["beam"] == beam and decode_header(records[0])["index"] == index
             and not decode_header(records[0])["flush"]]
    assert len(banks) == 1, f"{len(banks)} lists in the ring for beam {beam}, index {index:#x}"
    return banks[0]


async def flowing_bench(dut, seed, irq_enable=0):
    """A bench with the source never pausing, the second config in the inactive bank, and the block enabled."""
    bench = Bench(dut, seed=seed, port_order=True, stream_pause=0.0, axil_pause=0.0)
    await bench.start(trials=TRIALS)
    if irq_enable:
        await bench.driver.write("IRQ_ENABLE", irq_enable, expect=RESP_OKAY)
    await load_bank(bench, BANK_CONFIGS[1])
    await bench.enable()
    return bench, Traffic(bench.build, seed, trials=TRIALS)


@cocotb.test()
async def test_swaps_with_the_stream_flowing(dut):
    """Five swaps, each timed near the first header of a block set, with the source never pausing."""
    seed = 701
    bench, traffic = await flowing_bench(dut, seed)
    env = bench.env
    driver = bench.driver

    blocks = traffic.periods(6, lambda period, beam: directed_pulses(traffic, period, beam))
    starts = set_starts(blocks, env.beats_sent)
    bench.send(blocks)
    order = list(starts)

    # Each swap is aimed at the first header of a set, so that the response is offered a few clocks before or after
    # the header is accepted. The header's clock is estimated from the gaps before earlier sets' headers.
    accepted = env.stream_monitor.accepted
    swaps = []
    latency = 4
    for number, (target, shift) in enumerate(zip((3, 5, 7, 9, 11), (0, -2, 0, -1, 2))):
        old_bank = bench.model.bank
        header = starts[order[target]]
        await env.wait_until(lambda: len(accepted) > header - AIM_BEATS, 200000, f"the stream to reach set {target}")
        gaps = sorted(accepted[starts[key]] - accepted[starts[key] - AIM_BEATS] for key in order[1:target])
        aim = accepted[header - AIM_BEATS] + gaps[len(gaps) // 2] + shift
        await env.wait_cycles(aim - latency - env.cycle)
        issued = env.cycle
        await driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=RESP_OKAY)
        offered = bench.feed.last_transfer.offered
        latency = offered - issued

        # The set open on the old bank, or the one that just closed, still holds the swap
        await driver.write(f"LINK{old_bank}", 40, expect=RESP_SLVERR)
        await driver.write(GD_BASE + 4, 3, expect=RESP_SLVERR)
        swaps.append((offered, old_bank))
        assert len(accepted) < env.beats_sent, f"the stream had run dry by swap {number}"

        # The old bank is loaded with the next config once the old lists are out, with the stream still running
        await wait_swap_settled(bench)
        if number < 4:
            await load_bank(bench, BANK_CONFIGS[(number + 2) % len(BANK_CONFIGS)])
    await bench.drain_while_streaming()
    await bench.finish()

    # The set whose first header is nearest each swap's response takes its bank by the clock rule
    offsets = []
    for offered, old_bank in swaps:
        key = min(order, key=lambda key: abs(accepted[starts[key]] - offered))
        header_cycle = accepted[starts[key]]
        expected = old_bank if header_cycle < offered else 1 - old_bank
        seen = ring_list_bank(driver.lists, *key)
        offsets.append(header_cycle - offered)
        env.log.info("swap answered at cycle %d, set %s opened at cycle %d (%+d), bank %d", offered, key,
                     header_cycle, header_cycle - offered, seen)
        assert seen == expected, (f"the set whose header came {header_cycle - offered:+d} clocks from the swap "
                                  f"response used bank {seen}, the rule gives {expected}")
    assert any(-2 <= offset < 0 for offset in offsets) and any(0 <= offset <= 2 for offset in offsets), \
        f"no header came within two clocks before and after a swap response: {offsets}"
    banks = {decode_header(records[0])["bank"] for records in driver.lists}
    assert banks == {0, 1}, f"lists used banks {banks}"


async def probe_pending(bench, register, values, stop):
    """Write a bank register back to back until stop() holds, keeping each write's clocks and answer."""
    driver = bench.driver
    env = bench.env
    monitor = bench.feed.axil
    address = address_of(register)
    probes = []
    while not stop():
        issued = env.cycle
        resp = await driver.write(address, values[len(probes) % len(values)], mirror=False)
        probes.append((await monitor.write_of(env, address, issued), resp))
    return probes


async def poll_status(bench, stop):
    driver = bench.driver
    env = bench.env
    monitor = bench.feed.axil
    reads = []
    while not stop():
        issued = env.cycle
        value = await driver.read_value("STATUS")
        reads.append((await monitor.read_of(env, address_of("STATUS"), issued), value))
        await env.wait_cycles(3)
    return reads


async def pending_against_ring(dut, seed, stall_triggers):
    """A swap inside an open set, with bank writes and STATUS reads until well after the set's list is written."""
    bench = Bench(dut, seed=seed, port_order=True, axil_pause=0.0)
    await bench.start(trials=TRIALS, thresholds={"TRIG": 0x00C00})
    env = bench.env
    driver = bench.driver
    traffic = Traffic(bench.build, seed, trials=TRIALS)
    await bench.enable()

    def pulses(period, beam):
        if period == 0:
            return []
        return [Pulse(beam, trial, traffic.period_index(period), 60.5 + 40 * trial, 1, 0, 0, 30.0)
                for trial in (1, 2, 5)]

    await bench.run(traffic.periods(2, pulses))
    held = traffic.block_set(2, 0, pulses(2, 0))
    await bench.run(held[:TRIALS // 2])
    await bench.env.wait_stream_drained()

    # Swap with the set of period 2 open on the old bank
    if stall_triggers:
        bench.trigger_drops_allowed = True
        env.trig_sink.ready_probability = 0.0
        await env.wait_cycles(4)
        stalled_at = len(env.trig_sink.beats)
    old_bank = bench.model.bank
    await driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=RESP_OKAY)
    index = traffic.period_index(2)

    def old_list_written():
        return [cycle for cycle, header in bench.feed.list_cycles()
                if decode_header(header)["index"] == index and decode_header(header)["beam"] == 0]

    def stop():
        written = old_list_written()
        return bool(written) and env.cycle > written[0] + 300

    probe_det = cocotb.start_soon(probe_pending(bench, f"DET{old_bank}", [0x00F00, 0x00E80], stop))
    probe_window = cocotb.start_soon(probe_pending(bench, GD_BASE, [0x55, 0x66], stop))
    status = cocotb.start_soon(poll_status(bench, stop))
    bench.send(held[TRIALS // 2:] + traffic.block_set(2, 1, pulses(2, 1)) + traffic.block_set(3, 0, pulses(3, 0)))
    await env.wait_until(lambda: old_list_written() and env.cycle > old_list_written()[0] + 300, 200000,
                         "the old set's list and 300 clocks after it")
    probes = await probe_det + await probe_window
    reads = await status
    written = old_list_written()[0]
    bench.sync_model()
    model_triggers = [number for number in bench.model.trigger_lists
                      if decode_header(bench.model.lists[number][0])["index"] == index
                      and decode_header(bench.model.lists[number][0])["beam"] == 0]

    if stall_triggers:
        assert model_triggers, "the old set's list has no trigger, so the stalled stream holds nothing"
        assert len(env.trig_sink.beats) == stalled_at, "a trigger beat went out while the stream was stalled"
        assert int(dut.m_axis_trig_tvalid.value) == 1, "no trigger waits on the stalled stream"
        env.trig_sink.ready_probability = env.trigger_ready

    # Refused while the list is not in the ring, accepted once it is, and never refused again after that
    accepted_at = None
    for transfer, resp in sorted(probes, key=lambda probe: probe[0].accepted):
        if transfer.accepted <= written:
            assert resp == RESP_SLVERR, (f"a bank write accepted at cycle {transfer.accepted} was answered {resp}, "
                                         f"before the old list's last write response at cycle {written}")
        elif transfer.accepted > written + SWAP_SETTLE_CLOCKS:
            assert resp == RESP_OKAY, (f"a bank write accepted at cycle {transfer.accepted} was refused, "
                                       f"{transfer.accepted - written} clocks after the old list was written")
        if resp == RESP_OKAY and accepted_at is None:
            accepted_at = transfer.accepted
        assert resp == RESP_OKAY or accepted_at is None, f"a bank write was refused again at {transfer.accepted}"
    assert sum(1 for transfer, _ in probes if transfer.accepted <= written) >= 10, "too few probes before the list"
    env.log.info("old list written at cycle %d, first bank write accepted at cycle %d (%+d), %d probes",
                 written, accepted_at, accepted_at - written, len(probes))

    for transfer, value in reads:
        assert (value & STATUS_BANK) >> 1 == 1 - old_bank, f"STATUS {value:#x} at {transfer.offered}: bank not new"
        if transfer.offered <= written:
            assert value & STATUS_SWAP_PENDING, f"STATUS {value:#x} at cycle {transfer.offered} before the list"
        elif transfer.accepted > written + SWAP_SETTLE_CLOCKS:
            assert not value & STATUS_SWAP_PENDING, f"STATUS {value:#x} at cycle {transfer.accepted} after the list"

    # The model takes the values the probes left, then everything is compared
    for register, values in ((f"DET{old_bank}", [0x00F00, 0x00E80]), (GD_BASE, [0x55, 0x66])):
        await driver.write(register, values[0], expect=RESP_OKAY)
    await bench.drain_while_streaming()
    await bench.finish()


@cocotb.test()
async def test_swap_pending_until_the_list_is_written(dut):
    """Bank writes are refused until the old set's list has its last write response, then accepted."""
    await pending_against_ring(dut, 711, stall_triggers=False)


@cocotb.test()
async def test_swap_settles_with_the_trigger_stream_stalled(dut):
    """The same with the old list's triggers still waiting on a stalled trigger stream."""
    await pending_against_ring(dut, 712, stall_triggers=True)


IRQ_LIST_DROP = 1 << 1

# The interrupt follows the drop through IRQ_STATUS, so a write accepted this close before it is not judged
DROP_IRQ_CLOCKS = 2


@cocotb.test()
async def test_swap_settles_when_the_old_list_is_dropped(dut):
    """With the ring left full, the old set's list is dropped, and the swap stops pending at the drop."""
    seed = 713
    bench = Bench(dut, seed=seed, port_order=True, axil_pause=0.0)
    await bench.start(ring_size=4, trials=TRIALS)
    bench.drops_allowed = True
    env = bench.env
    driver = bench.driver
    traffic = Traffic(bench.build, seed, trials=TRIALS)
    await driver.write("IRQ_ENABLE", IRQ_LIST_DROP, expect=RESP_OKAY)
    await bench.enable()

    def pulses(period, beam):
        if period == 0:
            return []
        return [Pulse(beam, trial, traffic.period_index(period), 60.5 + 40 * trial, 1, 0, 0, 30.0)
                for trial in (1, 2, 5)]

    # Nobody reads the ring, so the lists of period 1 find it full
    bench.send(traffic.periods(2, pulses))
    held = traffic.block_set(2, 0, pulses(2, 0))
    bench.send(held[:TRIALS // 2])
    await env.wait_stream_drained()
    for _ in range(200):
        if await driver.read_value("CNT_LIST") + await driver.read_value("CNT_LIST_DROP") == 2 * bench.beams:
            break
        await env.wait_cycles(64)
    else:
        raise AssertionError("the lists of periods 0 and 1 were never written or dropped")

    # Swap with the set of period 2 open on the old bank, then watch for the next drop
    old_bank = bench.model.bank
    await driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=RESP_OKAY)
    await driver.write("IRQ_STATUS", 0x3F, expect=RESP_OKAY)
    await env.wait_cycles(4)
    assert int(dut.irq.value) == 0, "irq stays high after IRQ_STATUS was cleared"
    watch = IrqWatch(env)

    def stop():
        return watch.rose is not None and env.cycle > watch.rose + 300

    probe_det = cocotb.start_soon(probe_pending(bench, f"DET{old_bank}", [0x00F00, 0x00E80], stop))
    probe_window = cocotb.start_soon(probe_pending(bench, GD_BASE, [0x55, 0x66], stop))
    status = cocotb.start_soon(poll_status(bench, stop))
    bench.send(held[TRIALS // 2:] + traffic.block_set(2, 1, pulses(2, 1)))
    await env.wait_until(stop, 200000, "the old set's list to be dropped and 300 clocks after it")
    probes = await probe_det + await probe_window
    reads = await status
    dropped = watch.rose
    index = traffic.period_index(2)
    assert not [header for _, header in bench.feed.list_cycles()
                if decode_header(header)["index"] == index and decode_header(header)["beam"] == 0], \
        "the old set's list reached the ring, so the case was not reached"

    accepted_at = None
    for transfer, resp in sorted(probes, key=lambda probe: probe[0].accepted):
        if transfer.accepted < dropped - DROP_IRQ_CLOCKS:
            assert resp == RESP_SLVERR, (f"a bank write accepted at cycle {transfer.accepted} was answered {resp}, "
                                         f"before the drop raised irq at cycle {dropped}")
        elif transfer.accepted > dropped + SWAP_SETTLE_CLOCKS:
            assert resp == RESP_OKAY, (f"a bank write accepted at cycle {transfer.accepted} was refused, "
                                       f"{transfer.accepted - dropped} clocks after the drop raised irq")
        if resp == RESP_OKAY and accepted_at is None:
            accepted_at = transfer.accepted
        assert resp == RESP_OKAY or accepted_at is None, f"a bank write was refused again at {transfer.accepted}"
    assert sum(1 for transfer, _ in probes if transfer.accepted < dropped) >= 10, "too few probes before the drop"
    env.log.info("old list dropped, irq at cycle %d, first bank write accepted at cycle %d (%+d), %d probes",
                 dropped, accepted_at, accepted_at - dropped, len(probes))
    for transfer, value in reads:
        if transfer.offered < dropped - DROP_IRQ_CLOCKS:
            assert value & STATUS_SWAP_PENDING, f"STATUS {value:#x} at cycle {transfer.offered} before the drop"
        elif transfer.accepted > dropped + SWAP_SETTLE_CLOCKS:
            assert not value & STATUS_SWAP_PENDING, f"STATUS {value:#x} at cycle {transfer.accepted} after the drop"

    # The probes leave the old bank, which no set uses any more, so the model is not told of them
    await bench.finish()


class IrqWatch:
    def __init__(self, env):
        self.dut = env.dut
        self.rose = None
        env.ticker.add(self.step)

    def step(self, cycle, in_reset):
        if self.rose is None and not in_reset and int(self.dut.irq.value):
            self.rose = cycle


@cocotb.test()
async def test_enable_refused_while_draining(dut):
    """Enable is cleared inside a block under traffic, refused while the block drains, and taken after idle."""
    seed = 721
    bench = Bench(dut, seed=seed, port_order=True, stream_pause=0.0, axil_pause=0.0)
    await bench.start(trials=TRIALS)
    env = bench.env
    driver = bench.driver
    build = bench.build
    traffic = Traffic(build, seed, trials=TRIALS)
    await driver.write("IRQ_ENABLE", IRQ_IDLE, expect=RESP_OKAY)
    await bench.enable()
    await driver.write("IRQ_STATUS", 0x3F, expect=RESP_OKAY)

    # A pulse near the end of period 1 at the deepest level is carried, so the flush has a list to write
    level = build.levels - 1
    carried = [Pulse(beam, 4, traffic.period_index(1), build.block - 36.0, level, 1, 0, 30.0)
               for beam in range(build.beams)]
    blocks = traffic.periods(4, lambda period, beam: carried if period == 1 else directed_pulses(traffic, period, beam))
    starts = set_starts(blocks, env.beats_sent)
    bench.send(blocks)

    # Clear enable ten data beats into trial 3 of beam 0's period 2 set
    accepted = env.stream_monitor.accepted
    block_start = starts[(0, traffic.period_index(2))] + 3 * BEATS_PER_BLOCK
    await env.wait_until(lambda: len(accepted) >= block_start + 10, 200000, "the block to disable in")
    await driver.write("CTRL", 0, expect=RESP_OKAY)
    assert len(accepted) < block_start + BEATS_PER_BLOCK - 8, "the block ended before enable was cleared"
    watch = IrqWatch(env)

    # Setting enable is refused while draining, with a swap and a counter clear in the same write
    bank = bench.model.bank << 1
    for value in (CTRL_ENABLE, CTRL_ENABLE | CTRL_SWAP | CTRL_CLEAR):
        await driver.write("CTRL", value, expect=RESP_SLVERR)
    refused_at = bench.feed.last_transfer.accepted
    await driver.write("CTRL", 0, expect=RESP_OKAY)
    assert await driver.read_value("CTRL") == 0, "a refused CTRL write changed CTRL"
    status = await driver.read_value("STATUS")
    assert watch.rose is None, "idle came before the refused writes could be checked against the drain"
    assert status & (STATUS_IDLE | STATUS_ENABLED) == 0 and status & STATUS_BANK == bank, \
        f"STATUS {status:#x} after the refused writes, draining with bank {bank >> 1} expected"
    assert await driver.read_value("CNT_BLOCK") > 0, "the refused write cleared the counters"

    # The block finishes, nothing more goes in, and the flush lists come out before idle
    await env.wait_until(lambda: watch.rose is not None, 200000, "the idle interrupt")
    assert refused_at < watch.rose, "the refused writes were accepted after idle"
    assert len(accepted) == block_start + BEATS_PER_BLOCK, \
        f"{len(accepted) - block_start} beats of the block went in, the block and nothing after it expected"
    status = await driver.read_value("STATUS")
    assert status & (STATUS_IDLE | STATUS_ENABLED) == STATUS_IDLE, f"STATUS {status:#x} at the idle interrupt"
    await driver.drain_ring()
    bench.sync_model()
    bench.model.flush()
    flush_lists = [records for records in bench.model.lists if decode_header(records[0])["flush"]]
    assert flush_lists, "the model has no flush list, so the drain had no carried cluster"
    counters = await driver.counters()
    for name in COUNTERS:
        if name not in TIMING_COUNTERS:
            assert counters[name] == bench.model.counters[name], \
                f"{name} is {counters[name]} at idle, the model counts {bench.model.counters[name]}"
    seen_flush = [records for records in driver.lists if decode_header(records[0])["flush"]]
    assert seen_flush == flush_lists, "the flush lists in the ring differ from the model's"

    # After idle, enable is taken and the rest of the stream goes in
    await driver.write("CTRL", CTRL_ENABLE, expect=RESP_OKAY)
    await bench.drain_while_streaming()
    assert len(accepted) > block_start + BEATS_PER_BLOCK, "no beat went in after enabling again"
    counters = await bench.finish()
    assert counters["CNT_ORDER"] >= 1, "the set cut by the drain did not restart as an order error"


def send_with_cut_set(bench, traffic, data_beats):
    """Four periods whose period 2 set of beam 0 ends short with no tlast, so beam 1's first header ends it.

    Returns the index of period 2 and the beat number of that header.
    """
    blocks = traffic.periods(4, lambda period, beam: directed_pulses(traffic, period, beam))
    index = traffic.period_index(2)
    last = [block for block in blocks if block.beam == 0 and block.index == index][-1]
    last.data_beats = data_beats
    last.tlast = False
    base = bench.env.beats_sent
    beats = bench.send(blocks)
    for number, (tdata, tuser, _) in enumerate(beats):
        if tuser & 1 and (tuser >> 1) & 0x7 == 1 and (tuser >> 4) & 0x3FF == 0 and tdata == index:
            return index, base + number
    raise AssertionError(f"no header of beam 1, trial 0 at index {index:#x}")


async def finish_short_header_case(bench, index, old_bank, cause):
    counters = await bench.finish()
    assert counters["CNT_SHORT"] == 1, f"CNT_SHORT is {counters['CNT_SHORT']}, one short block expected"
    assert ring_list_bank(bench.driver.lists, 0, index) == old_bank, "the set of the short block left its bank"
    seen = ring_list_bank(bench.driver.lists, 1, index)
    assert seen == 1 - old_bank, f"the set opened by the {cause} used bank {seen}, its block started on " \
                                 f"bank {1 - old_bank}"


# A short header's block must start this many clocks after the swap response, so the case is far from the edge
START_MARGIN = 8


@cocotb.test()
async def test_swap_while_a_short_header_waits(dut):
    """A swap answered after a header that ends a block short, and before its own block starts."""
    bench, traffic = await flowing_bench(dut, 731)
    env = bench.env
    index, header = send_with_cut_set(bench, traffic, 20)

    # Swap as soon as the header is in, while the short block is still being padded
    accepted = env.stream_monitor.accepted
    await env.wait_until(lambda: len(accepted) > header, 200000, "the header that ends the block short")
    old_bank = bench.model.bank
    await bench.driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=RESP_OKAY)
    offered = bench.feed.last_transfer.offered
    await env.wait_until(lambda: len(accepted) > header + 1, 20000, "the first data beat after the header")
    env.log.info("header at cycle %d, swap response at cycle %d, next data beat at cycle %d",
                 accepted[header], offered, accepted[header + 1])
    assert accepted[header] < offered, "the swap was answered before the header went in"
    assert accepted[header + 1] >= offered + START_MARGIN, \
        f"the header's block started within {accepted[header + 1] - offered} clocks of the swap response"

    await wait_swap_settled(bench)
    await bench.drain_while_streaming()
    await finish_short_header_case(bench, index, old_bank, "short header")


@cocotb.test()
async def test_swap_while_a_header_is_held_disabled(dut):
    """A header that ends a block short after enable is cleared waits through idle and a swap to the enable."""
    bench, traffic = await flowing_bench(dut, 732, irq_enable=IRQ_IDLE)
    env = bench.env
    driver = bench.driver
    await driver.write("IRQ_STATUS", 0x3F, expect=RESP_OKAY)
    cut_beats = 40
    index, header = send_with_cut_set(bench, traffic, cut_beats)

    # Clear enable ten data beats into the cut block, so its header arrives while the block drains
    accepted = env.stream_monitor.accepted
    cut_start = header - cut_beats - 1
    await env.wait_until(lambda: len(accepted) > cut_start + 10, 200000, "the cut block")
    await driver.write("CTRL", 0, expect=RESP_OKAY)
    assert len(accepted) <= header, "the header went in before enable was cleared"
    watch = IrqWatch(env)
    await env.wait_until(lambda: watch.rose is not None, 200000, "the idle interrupt")
    await env.wait_cycles(200)
    assert len(accepted) == header + 1, \
        f"{len(accepted) - header - 1} beats after the header went in while disabled, the header and none after"
    await driver.drain_ring()
    bench.sync_model()
    bench.model.flush()
    assert bench.model.held is not None, "the model holds no header, so the case was not reached"

    # Swap while idle, then enable, which starts the held header's block on the new bank
    old_bank = bench.model.bank
    await driver.swap_banks(enabled=False)
    assert (await driver.read_value("STATUS") & STATUS_BANK) >> 1 == 1 - old_bank, "the idle swap did not settle"
    await driver.write("CTRL", CTRL_ENABLE, expect=RESP_OKAY)
    await bench.drain_while_streaming()
    await finish_short_header_case(bench, index, old_bank, "held header")
