"""Test flow of the ring-buffer controller: bring-up, voltage and trigger traffic, and the final comparison."""

import random

from vrb_model import (ADDRESS, COUNTERS, KIND_PACKET, KIND_TRAILER, STATE_NAMES, VALID, VrbBuild, VrbModel,
                       make_word1, registers)

from vrb_env import TestFailure, VrbEnv

OKAY = 0
SLVERR = 2
DATA_BASE = 0x0000_0040_0000_0000
TAG_BASE = 0x0000_0080_1000_0000
MASK64 = (1 << 64) - 1


def volt_header(beam, channel, frame, samples, restart=False):
    return (frame * samples & MASK64) | channel << 64 | beam << 80 | int(restart) << 88


class VrbBench:
    def __init__(self, dut, seed=1, allow_room_drops=False, **env_options):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed + 1000)
        self.env = VrbEnv(dut, seed=seed, **env_options)
        self.allow_room_drops = allow_room_drops
        self.build = None
        self.model = None
        self.triggers_sent = 0
        self.epoch = 0x100 + seed % 0x1000

    # bring-up
    async def start(self, ticker=None):
        """Reset and bring up the block, or with a ticker, join a clock and reset that another bench drives."""
        if ticker is None:
            await self.env.start()
        else:
            self.env.attach(ticker)
        await self.env.cycles(RESET_SETTLE)
        ident = await self.read("ID")
        self.build = VrbBuild.large() if (ident >> 8) & 0xFF else VrbBuild.small()
        expected = registers.build_values(self.build)
        for name in ("ID", "SIZE0", "SIZE1"):
            value = await self.read(name)
            if value != expected[name]:
                self.env.error(f"{name} reads {value:#x}, the build gives {expected[name]:#x}")
        return self.build

    async def write(self, name, value, strb=0xF, expect=OKAY):
        address = ADDRESS[name] if isinstance(name, str) else name
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        response = await self.env.axil.write(address + lanes[0], data[lanes[0]:lanes[-1] + 1])
        resp = int(response.resp)
        if expect is not None and resp != expect:
            self.env.error(f"clock {self.env.cycle}: write {name} = {value:#x} answered {resp}, expected {expect}")
        return resp

    async def read(self, name, expect=OKAY):
        address = ADDRESS[name] if isinstance(name, str) else name
        response = await self.env.axil.read(address, 4)
        resp = int(response.resp)
        if expect is not None and resp != expect:
            self.env.error(f"clock {self.env.cycle}: read {name} answered {resp}, expected {expect}")
        return int.from_bytes(response.data, "little")

    async def configure(self, f=4, ratio=0x100, offset=0, pre=0, post=0, wait_limit=20000, delays=None,
                        irq_enable=0x7, enable=True):
        build = self.build
        self.f = f
        await self.write("EPOCH", self.epoch)
        await self.write("F", f)
        await self.write("DATA_BASE_LO", DATA_BASE & 0xFFFFFFFF)
        await self.write("DATA_BASE_HI", DATA_BASE >> 32)
        await self.write("TAG_BASE_LO", TAG_BASE & 0xFFFFFFFF)
        await self.write("TAG_BASE_HI", TAG_BASE >> 32)
        await self.set_window(ratio, offset, pre, post, wait_limit)
        await self.load_delays([0] * build.channels if delays is None else delays)
        await self.write("IRQ_ENABLE", irq_enable)
        if enable:
            await self.write("CTRL", 1)

    async def set_window(self, ratio=0x100, offset=0, pre=0, post=0, wait_limit=20000, expect=OKAY):
        await self.write("RATIO", ratio, expect=expect)
        await self.write("OFFSET_LO", offset & 0xFFFFFFFF, expect=expect)
        await self.write("OFFSET_HI", (offset >> 32) & 0xFFFFFFFF, expect=expect)
        await self.write("PRE", pre, expect=expect)
        await self.write("POST", post, expect=expect)
        await self.write("WAIT_LIMIT", wait_limit, expect=expect)

    async def load_delays(self, delays):
        await self.write("DELAY_INDEX", 0)
        for value in delays:
            await self.write("DELAY_DATA", value & 0xFFFFFF)

    # traffic
    def packet_beats(self, beam, channel, frame, restart=False, data_beats=None, header=None):
        build = self.build
        words = [self.rng.getrandbits(128) for _ in range(build.data_beats if data_beats is None else data_beats)]
        first = volt_header(beam, channel, frame, build.samples, restart) if header is None else header
        # bits 127:89 of a header are ignored, so they carry noise
        first |= self.rng.getrandbits(39) << 89
        return [(first, 1)] + [(word, 0) for word in words]

    def send_frames(self, beam, frames, channels=None, shuffle=True, restart_first=False, skip=(), gap_after=0):
        """Every channel of each frame, in a random channel order within the frame."""
        beats = []
        for number, frame in enumerate(frames):
            order = list(range(self.build.channels)) if channels is None else list(channels)
            if shuffle:
                self.rng.shuffle(order)
            for channel in order:
                if (frame, channel) in skip:
                    continue
                beats += self.packet_beats(beam, channel, frame, restart=restart_first and number == 0
                                           and channel == order[0])
            beats += [None] * gap_after
        self.env.volt.queue.extend(beats)
        return beats

    def send_beats(self, beats):
        self.env.volt.queue.extend(beats)

    def trigger_words(self, toa_samples, level=0, trial=0, beam=0, fraction=0, other=0):
        return toa_samples & MASK64, make_word1(level, trial, beam, fraction, other)

    def send_trigger(self, word0, word1, dumped=True):
        """Queue a trigger, which the test expects to give a dump unless dumped is False."""
        self.env.trig.queue.extend([(word0, 0), (word1, 1)])
        self.triggers_sent += int(dumped)

    def trigger_for_frame(self, frame, beam=0, level=0, trial=0):
        """A trigger whose reference sample lies inside frame at RATIO 1.0 and OFFSET 0."""
        samples = self.build.samples
        return self.trigger_words(frame * samples + samples // 2, level, trial, beam)

    # waiting
    async def wait_streams(self, limit=400000):
        await self.env.wait_until(lambda: self.env.volt.idle() and self.env.trig.idle(), limit,
                                  "the voltage and trigger streams to drain")

    async def wait_dumps(self, count, limit=400000):
        await self.env.wait_until(lambda: self.env.sink.trailers >= count, limit, f"{count} dumps")

    async def wait_status(self, bits, limit=400000, poll=50):
        for _ in range(0, limit, poll):
            await self.env.cycles(poll)
            status = await self.read("STATUS")
            if status & bits == bits:
                return status
        raise TestFailure(f"STATUS never showed {bits:#x} within {limit} clocks")

    async def finish(self, drain=True, compare=True):
        """Let the traffic end, disable the block, wait for drained, then replay the model and compare."""
        if drain:
            await self.wait_streams()
            await self.wait_dumps(self.expected_dumps())
            await self.env.cycles(self.env.write_latency + 50)
            await self.write("CTRL", 0)
            await self.wait_status(registers.STATUS_IDLE | registers.STATUS_DRAINED)
        counters = {}
        for name in COUNTERS:
            counters[name] = await self.read(name)
        irq_status = await self.read("IRQ_STATUS")
        if compare:
            self.compare(counters, irq_status)
        return counters

    def expected_dumps(self):
        return self.triggers_sent

    def replay(self):
        self.model = VrbModel(self.build, allow_room_drops=self.allow_room_drops).run(self.env.trace)
        return self.model

    def compare(self, counters, irq_status):
        model = self.replay()
        env = self.env
        for error in model.errors:
            env.error(f"model: {error}")
        for name in COUNTERS:
            if counters[name] != model.counters[name]:
                env.error(f"{name} reads {counters[name]}, the model counts {model.counters[name]}")
        if irq_status != model.irq_status:
            env.error(f"IRQ_STATUS reads {irq_status:#x}, the model gives {model.irq_status:#x}")
        self.check_payloads()
        env.log.info("compared %d dumps, %d packets, %d memory writes, %d reads; %d packets with more than one "
                     "possible state", len(model.dumps), sum(sum(dump.counts) for dump in model.dumps),
                     len(env.trace.aw), len(env.trace.ar), len(model.ambiguous))

    def check_payloads(self):
        """Every valid packet in a dump carries the voltages of an accepted packet of its beam, channel and frame."""
        sent = {}
        for packet in self.model.packets:
            if packet.complete_cycle is not None:
                sent.setdefault((packet.beam, packet.channel, packet.frame), []).append(list(packet.beats))
        for number, (beam, channel, frame, data) in enumerate(self.valid_packets()):
            if data not in sent.get((beam, channel, frame), []):
                self.env.error(f"valid packet of beam {beam} channel {channel} frame {frame} carries voltages "
                               "that were never sent for it")
                break

    # dump stream, as seen
    def dumps_seen(self):
        """Each whole dump as its header words, its packets (beam, channel, frame, state, data beats) and its
        trailer."""
        dumps = []
        current = None
        packet = None
        resets = self.env.trace.resets
        for cycle, data, kind, last in self.env.trace.dump:
            # a dump cut by a reset is left out
            if current is not None and any(current["start"] < reset <= cycle for reset in resets):
                current = None
                packet = None
            if current is None:
                current = {"header": [data], "packets": [], "trailer": None, "start": cycle}
                continue
            if kind == 1:
                current["header"].append(data)
            elif kind == KIND_PACKET:
                packet = [(data >> 80) & 0xFF, (data >> 64) & 0xFFFF, (data & MASK64) // self.build.samples,
                          (data >> 88) & 0x7, []]
                current["packets"].append(packet)
            elif kind == 0 and packet is not None:
                packet[4].append(data)
            if kind == KIND_TRAILER:
                current["trailer"] = data
                dumps.append(current)
                current = None
                packet = None
        return dumps

    def valid_packets(self):
        for dump in self.dumps_seen():
            for beam, channel, frame, state, data in dump["packets"]:
                if state == VALID:
                    yield beam, channel, frame, data

    def state_counts(self):
        counts = [0] * 5
        for dump in self.dumps_seen():
            for packet in dump["packets"]:
                if packet[3] < 5:
                    counts[packet[3]] += 1
        return dict(zip(STATE_NAMES, counts))

    def assert_clean(self, exact=True):
        errors = list(self.env.errors)
        if exact and self.model is not None and self.model.ambiguous:
            first = self.model.ambiguous[0]
            errors.append(f"{len(self.model.ambiguous)} packets hit a timing boundary the test should avoid, first "
                          f"beam {first[1]} channel {first[2]} frame {first[3]} could be {first[4]}")
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# Clocks after reset before the first register access
RESET_SETTLE = 4


async def landed_ring(bench, beams, frames, settle=20):
    """Stream every channel of the frames for each beam and wait until the writes have all had their responses,
    which is when the memory has been idle for a while with nothing outstanding."""
    for beam in beams:
        bench.send_frames(beam, frames)
    await bench.wait_streams()
    await wait_writes(bench)
    await bench.env.cycles(settle)


async def wait_writes(bench, quiet=60):
    env = bench.env
    memory = env.memory

    def idle():
        if memory.outstanding() or memory.w_beats:
            return False
        last = env.trace.aw[-1][0] if env.trace.aw else 0
        return env.cycle - last > quiet
    await env.wait_until(idle, 400000, "every write response")


def dispersed_delays(build, step=0.75):
    """Delay per trial of each channel, largest at channel 0, in signed Q8."""
    return [round((build.channels - 1 - channel) * step * 256) for channel in range(build.channels)]
