"""Test flow shared by the top-level tests: bring-up, traffic into block and model, and the final check."""

import numpy as np

from mfb_model import Build, MfbModel, decode_candidate, decode_header, make_templates

from mfb_ctx_record import RECORD_BEATS, RECORD_BYTES, record_errors
from mfb_driver import (RESP_OKAY, STATUS_BANK, STATUS_IDLE, Driver, build_reset_values)
from mfb_env import MfbEnv
from mfb_port_order import PortOrderFeed
from mfb_scoreboard import Scoreboard

CTX_BASE = 0x2_4000_0000
RING_BASE = 0x0010_0000
RING_SIZE = 512


class Bench:
    def __init__(self, dut, seed=1, trace=False, port_order=False, **env_options):
        self.dut = dut
        # Hand the model each beat at the clock the port accepts it, rather than when it is queued
        self.port_order = port_order
        self.feed = None
        self.trace = trace
        self.set_last_beat = {}
        self.block_samples = {}
        self.seed = seed
        self.env = MfbEnv(dut, seed=seed, **env_options)
        self.rng = np.random.default_rng(seed)
        self.model = None
        self.build = None
        self.drops_allowed = False
        self.trigger_drops_allowed = False

    async def start(self, ring_size=RING_SIZE, ctx_base=CTX_BASE, ring_base=RING_BASE, beams=None, trials=None,
                    thresholds=None, epoch=0):
        await self.env.start()
        await self.program(ring_size, ctx_base, ring_base, beams, trials, thresholds, epoch)

    async def program(self, ring_size=RING_SIZE, ctx_base=CTX_BASE, ring_base=RING_BASE, beams=None, trials=None,
                      thresholds=None, epoch=0):
        """Program a block fresh from reset, with a model fresh from reset beside it."""
        self.driver = Driver(self.env)
        self.trigger_start = len(self.env.trig_sink.triggers)

        # build from the ID register, cross-checked with the size registers
        ident = await self.driver.read_value("ID")
        self.build = Build.large() if (ident >> 8) & 0xFF else Build.small()
        expected = build_reset_values(self.build)
        for name in ("ID", "SIZE0", "SIZE1", "SIZE2"):
            value = await self.driver.read_value(name)
            assert value == expected[name], f"{name} reads {value:#x}, the build gives {expected[name]:#x}"

        # Ring room is timing dependent, so the model produces every list and the counters account for drops
        self.model = MfbModel(self.build, trace=self.trace, ring_capacity=False)
        self.driver.model = self.model
        self.feed = PortOrderFeed(self.env, self.model)
        self.driver.feed = self.feed
        self.beams = self.build.beams if beams is None else beams
        self.trials = self.build.trials if trials is None else trials
        self.coefficients, self.group_delays = self.template_bank()

        # bank 0 through the window and an idle swap, then bank 1 the same
        await self.driver.load_coefficients(self.coefficients, self.group_delays)
        await self.driver.swap_banks()
        await self.driver.load_coefficients(self.coefficients, self.group_delays)
        status = await self.driver.read_value("STATUS")
        assert status & STATUS_IDLE, f"STATUS {status:#x} is not idle after reset"
        assert status & STATUS_BANK, f"STATUS {status:#x}: the idle swap did not take effect at once"
        if thresholds:
            for bank in (0, 1):
                await self.driver.load_thresholds(bank, thresholds)
        await self.driver.configure(ctx_base, ring_base, ring_size, self.beams, self.trials, epoch)
        self.check_records(ctx_base)

    def check_records(self, ctx_base):
        """Check the layout and check word of every context record the block writes, under the model's epoch."""
        build = self.build

        def check(address, beats):
            series, offset = divmod(address - ctx_base, RECORD_BYTES)
            if offset or not 0 <= series < build.series or len(beats) != RECORD_BEATS:
                return [f"{len(beats)} beats at offset {offset} of the record of series {series}"]
            return record_errors(beats, series, self.model.epoch, build)
        self.env.ctx_mem.write_check = check

    def template_bank(self):
        bank = make_templates(self.build)
        self.bank = bank
        return [list(map(int, row)) for row in bank.coefficients], [int(gd) for gd in bank.gd]

    async def enable(self):
        await self.driver.enable()

    def send(self, blocks):
        beats = []
        for block in blocks:
            beats += block.beats(self.rng)
            # beat number of the block's last beat, for latencies measured from a block set's close
            self.set_last_beat[(block.beam, block.index)] = self.env.beats_sent + len(beats) - 1
            self.block_samples[(block.beam, block.trial, block.index)] = block.samples
        self.send_beats(beats)
        return beats

    def set_close_cycle(self, beam, index):
        beat = self.set_last_beat.get((beam, index))
        accepted = self.env.stream_monitor.accepted
        return accepted[beat] if beat is not None and beat < len(accepted) else None

    def trigger_earliest_cycle(self, number):
        """No cycle before the last input beat of a model list's block set can have produced the list's triggers."""
        if number is None:
            return 0
        header = decode_header(self.model.lists[number][0])
        if header["flush"]:
            return 0
        cycle = self.set_close_cycle(header["beam"], header["index"])
        return 0 if cycle is None else cycle

    def list_earliest_cycle(self, number):
        """No cycle before the pass that let the list be judged, nor before its own set closed, can have sent it.

        With coincidence off every list is judged by its own pass.
        """
        closer = self.model.judged_by[number]
        return max(self.trigger_earliest_cycle(number), self.trigger_earliest_cycle(closer))

    def send_beats(self, beats):
        if self.port_order:
            self.feed.queue(self.env.beats_sent, beats)
        else:
            for tdata, tuser, tlast in beats:
                self.model.push_beat(tdata, tuser, bool(tlast))
        self.env.send_beats(beats)

    def sync_model(self):
        """Bring the model up to every beat and list the ports have seen so far."""
        self.feed.sync()

    async def run(self, blocks, drain_every=512):
        """Send blocks and keep the ring drained until the stream has gone in."""
        self.send(blocks)
        await self.drain_while_streaming(drain_every)

    async def drain_while_streaming(self, drain_every=512, drain=True):
        env = self.env
        while not (env.source.idle() and len(env.stream_monitor.accepted) >= env.beats_sent):
            await env.wait_cycles(drain_every)
            if drain:
                await self.driver.drain_ring()

    async def finish(self, compare=True):
        """Stop the block, flush the model and compare everything."""
        await self.env.wait_stream_drained()
        await self.driver.disable_and_wait_idle()
        self.sync_model()
        self.model.flush()
        await self.driver.drain_ring()
        counters = await self.driver.counters()
        if compare:
            self.check(counters)
        return counters

    def check(self, counters):
        env = self.env
        self.scoreboard = Scoreboard(env, self.model, decode_header, decode_candidate)
        seen_lists = self.driver.lists
        seen_triggers = env.trig_sink.triggers[self.trigger_start:]
        self.scoreboard.compare_lists(seen_lists)
        self.scoreboard.compare_triggers(seen_triggers)
        self.scoreboard.reconcile_counters(counters, seen_lists, seen_triggers)
        if self.driver.partial:
            env.error(f"a list in the ring stops after {len(self.driver.partial)} records")
        # Where the ring or the FIFO cannot fill nothing may be dropped, and elsewhere only for want of room
        if self.drops_allowed:
            self.scoreboard.check_list_drops(self.driver.ring_size, self.driver.freed_by, self.list_earliest_cycle)
        elif self.scoreboard.dropped_lists:
            env.error(f"{len(self.scoreboard.dropped_lists)} lists missing from a ring that was never full")
        if self.trigger_drops_allowed:
            self.scoreboard.check_trigger_drops(self.trigger_earliest_cycle)
        elif self.scoreboard.dropped_triggers:
            env.error(f"{len(self.scoreboard.dropped_triggers)} triggers missing, and the FIFO never filled")
        env.log.info("compared %d lists (%d dropped), %d triggers (%d dropped), %d model lists",
                     len(seen_lists), len(self.scoreboard.dropped_lists), len(seen_triggers),
                     len(self.scoreboard.dropped_triggers), len(self.model.lists))
        self.assert_clean()

    def assert_clean(self):
        errors = self.env.collect_errors()
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    async def expect_ok(self, register, value):
        return await self.driver.write(register, value, expect=RESP_OKAY)
