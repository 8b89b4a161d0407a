"""Transaction-level model of the ring-buffer controller, replayed over the port events of a test."""

import bisect
from collections import deque
from dataclasses import dataclass, field, replace

from .build import VrbBuild
from .registers import (ADDRESS, COUNTER_MAX, COUNTERS, CTRL_CLEAR, CTRL_ENABLE, IRQ_DROP, IRQ_DUMP, IRQ_ERROR,
                        NAME, OKAY, RESET, SLVERR, STATUS_DRAINED, STATUS_ENABLED, STATUS_IDLE, WRITABLE,
                        build_values, merge_strobes)
from .trace import Trace
from .window import MASK64, Trigger, plan_dump

VALID, EXPIRED, MISSING, UNWRITTEN, READ_ERROR = range(5)
STATE_NAMES = ("valid", "expired", "missing", "not written", "read error")
STATE_COUNTERS = ("CNT_VALID", "CNT_EXPIRED", "CNT_MISSING", "CNT_UNWRITTEN", "CNT_READ_ERROR")
KIND_DATA, KIND_HEADER, KIND_PACKET, KIND_TRAILER = range(4)
TAG_MAGIC = 0x5654

# The reader samples the frame state a few clocks before it decides, and a wait may end up to 12 clocks after the
# frame is seen to land or the limit runs out, so a decision is allowed to have used frame state this many clocks old.
SLACK = 12

# A dump is in progress up to and including the edge after the one that accepts its trailer
IDLE_AFTER_TRAILER = 2

# A dump whose trigger finds the block idle tests its first packet this many clocks after the trigger's second beat.
# A waiting packet is tested every WAIT_TEST_PERIOD clocks. For rule 1 a test sees the headers accepted HEADER_SEEN
# clocks before it and earlier. It sees a landing that a header completes when that header is LANDING_HEADER_SEEN
# clocks old, and one that a write response completes when the response is RESPONSE_SEEN clocks old. The limit runs
# out WAIT_LIMIT_AFTER clocks after the first test that found the packet waiting.
FIRST_TEST = {"small": 27, "large": 27}
WAIT_TEST_PERIOD = 3
HEADER_SEEN = 5
LANDING_HEADER_SEEN = 6
RESPONSE_SEEN = 7
WAIT_LIMIT_AFTER = 2
READ = "read"

# Order of the events of one clock edge. Checks that use the state before the edge come first.
(P_RESET, P_REG_CHECK, P_R, P_AR, P_DUMP, P_VOLT, P_TRIG, P_AW, P_W, P_B, P_REG_EFFECT) = range(11)

@dataclass
class BeamState:
    live: bool = False
    newest: int = 0
    start: int = 0
    restarts: int = 0


class BeamHistory:
    """Frame state of one beam after every change, looked up as it was before a clock edge."""

    def __init__(self):
        self.cycles = []
        self.states = []

    def record(self, cycle, state):
        if self.states and self.states[-1] == state:
            return
        if self.cycles and self.cycles[-1] == cycle:
            self.states[-1] = replace(state)
        else:
            self.cycles.append(cycle)
            self.states.append(replace(state))

    def before(self, cycle):
        position = bisect.bisect_left(self.cycles, cycle)
        return self.states[position - 1] if position else BeamState()

    def changes(self, first, last):
        """Clocks in (first, last] from which a different state is seen."""
        low = bisect.bisect_left(self.cycles, first)
        high = bisect.bisect_left(self.cycles, last)
        return [cycle + 1 for cycle in self.cycles[low:high]]


@dataclass(eq=False)
class Packet:
    ordinal: int
    beam: int
    channel: int
    frame: int
    index: int
    restarts: int
    epoch: int
    header_cycle: int
    address: int
    tag_address: int
    beats: list = field(default_factory=list)
    complete_cycle: int = None
    dropped: str = None
    end_cycle: int = None
    written_cycle: int = None

    def tag(self):
        return (self.index | self.channel << 64 | self.beam << 80 | self.epoch << 88 | self.restarts << 104
                | TAG_MAGIC << 112)


@dataclass
class ReadPair:
    slot: int
    tag_cycle: int
    data_cycle: int = None
    tag_beat: int = None
    data_beats: list = field(default_factory=list)
    error: bool = False
    done_cycle: int = None


@dataclass
class Dump:
    plan: object
    sequence: int
    trigger_cycle: int
    start_low: int
    packets: list
    stage: str = "header1"
    position: int = 0
    decided_low: int = 0
    data_expected: list = field(default_factory=list)
    counts: list = field(default_factory=lambda: [0] * 5)
    from_idle: bool = False


class VrbModel:
    """run(trace) replays a test's port events in clock order and checks every write, read request and dump beat.
    Afterwards errors, counters, irq_status, registers, dumps and ambiguous hold the outcome.

    A packet that was not read was decided at a clock the ports do not show, so the model allows every state that a
    decision at one of the possible clocks would give, and lists the packet in ambiguous when there was more than
    one. allow_room_drops lets complete packets that were never written count as dropped for room."""

    def __init__(self, build, allow_room_drops=False, max_errors=200):
        self.build = build if isinstance(build, VrbBuild) else VrbBuild.named(build)
        self.allow_room_drops = allow_room_drops
        self.max_errors = max_errors
        self.delays = [None] * self.build.channels

    # public entry
    def run(self, trace: Trace):
        self.delays_at_start = list(self.delays)
        prepass = _Replay(self, trace, room=None)
        prepass.replay(inputs_only=True)
        room, abandoned, bursts = infer_room_drops(prepass.accepted, trace, self.build)
        self.place_freed = place_freed(bursts, trace, self.build)
        self.delays = list(self.delays_at_start)
        replay = _Replay(self, trace, room=room)
        replay.replay(inputs_only=False)
        if room and not self.allow_room_drops:
            replay.error(0, f"{len(room)} complete packets were never written (first at header clock "
                            f"{min(packet.header_cycle for packet in prepass.accepted if packet.ordinal in room)})")
        self.replay = replay
        self.errors = replay.errors
        self.counters = replay.counters
        self.irq_status = replay.registers["IRQ_STATUS"]
        self.registers = replay.registers
        self.dumps = replay.finished_dumps
        self.ambiguous = replay.ambiguous
        self.packets = replay.accepted
        self.room_dropped = room
        self.abandoned = abandoned
        return self

    def read_value(self, name):
        """Register value after the replay, for registers whose value does not depend on timing."""
        return self.replay.read_register(ADDRESS[name])


def infer_room_drops(accepted, trace, build):
    """Ordinals of complete packets that no data write carries. Packets are written in the order in which they
    became complete, so a packet passed over by a later write, or left unwritten at the end of the test, was
    dropped for room. One left unwritten when a reset came was abandoned by it. bursts gives the place in trace.aw
    of each written packet's data burst."""
    data_writes = [(cycle, address, number) for number, (cycle, address, length, *_) in enumerate(trace.aw)
                   if length == build.data_beats - 1]
    complete = [packet for packet in accepted if packet.complete_cycle is not None and packet.dropped is None]
    room = set()
    abandoned = set()
    bursts = {}
    position = 0
    for packet in complete:
        if position < len(data_writes) and data_writes[position][1] == packet.address \
                and data_writes[position][0] > packet.complete_cycle:
            bursts[packet.ordinal] = data_writes[position][2]
            position += 1
            continue
        later_reset = [cycle for cycle in trace.resets if cycle > packet.header_cycle]
        written_later = position < len(data_writes) and (not later_reset or data_writes[position][0] < later_reset[0])
        if later_reset and not written_later:
            abandoned.add(packet.ordinal)
        else:
            room.add(packet.ordinal)
    return room, abandoned, bursts


def place_freed(bursts, trace, build):
    """Edge at which each written packet gives up its place in the packet FIFO, which is the edge that accepts its
    last data beat but one on W. W beats follow the order of the bursts on AW, matched afresh after every reset."""
    resets = sorted(trace.resets)
    beats = {}
    for cycle, *_ in trace.w:
        beats.setdefault(bisect.bisect_right(resets, cycle), []).append(cycle)
    taken = {}
    edges = {}
    for number, (cycle, address, length, *_) in enumerate(trace.aw):
        segment = bisect.bisect_right(resets, cycle)
        first = taken.get(segment, 0)
        edges[number] = beats.get(segment, [])[first:first + length + 1]
        taken[segment] = first + length + 1
    freed = {}
    for ordinal, number in bursts.items():
        burst = edges[number]
        freed[ordinal] = burst[build.data_beats - 2] if len(burst) >= build.data_beats - 1 else None
    return freed


class _Replay:
    def __init__(self, model, trace, room):
        self.model = model
        self.build = model.build
        self.trace = trace
        self.room = room or set()
        self.errors = []
        self.ambiguous = []
        self.finished_dumps = []
        self.accepted = []
        self.ordinal = 0
        self._reset_state(0)

    def error(self, cycle, message):
        if len(self.errors) < self.model.max_errors:
            self.errors.append(f"clock {cycle}: {message}")

    # state
    def _reset_state(self, cycle):
        build = self.build
        self.registers = dict(RESET)
        self.counters = {name: 0 for name in COUNTERS}
        self.irq_at = {}
        self.enabled = False
        self.enable_history = [(cycle, False)]
        self.epoch = 0
        self.beams = [BeamState() for _ in range(build.beams)]
        if not hasattr(self, "history"):
            self.history = [BeamHistory() for _ in range(build.beams)]
        for beam in range(build.beams):
            self.history[beam].record(cycle, self.beams[beam])
        self.beam_packets = [[] for _ in range(build.beams)]
        self.current = None
        self.stray = False
        self.data_queue = deque()
        self.tag_queue = deque()
        self.bursts = []
        self.w_beats = []
        self.w_used = 0
        self.b_count = 0
        self.open_writes = 0
        self.read_targets = deque()
        self.pairs = deque()
        self.trigger_words = None
        self.triggers = deque()
        self.dump = None
        self.dump_closed = None
        self.sequence = 0
        self.last_decided = cycle
        self.reg_decisions = {}
        self.window_writes = {}

    def count(self, name, amount=1):
        self.counters[name] = min(COUNTER_MAX, self.counters[name] + amount)

    def raise_irq(self, cycle, bit):
        self.registers["IRQ_STATUS"] |= bit
        self.irq_at[cycle] = self.irq_at.get(cycle, 0) | bit

    def f(self):
        return self.registers["F"] & 0x1F

    def data_base(self):
        low = self.registers["DATA_BASE_LO"] & ~(self.build.packet_bytes - 1) & 0xFFFFFFFF
        return self.registers["DATA_BASE_HI"] << 32 | low

    def tag_base(self):
        return self.registers["TAG_BASE_HI"] << 32 | (self.registers["TAG_BASE_LO"] & 0xFFFFFFF0)

    def slot(self, beam, channel, frame):
        frames = 1 << self.f()
        return (beam * frames + frame % frames) * self.build.channels + channel

    def enabled_before(self, cycle):
        state = False
        for changed, value in self.enable_history:
            if changed >= cycle:
                break
            state = value
        return state

    def idle(self, cycle=None):
        """Idle as a write accepted at the edge cycle sees it, or after the replay without one."""
        if self.triggers or self.dump is not None:
            return False
        return cycle is None or self.dump_closed is None or cycle >= self.dump_closed + IDLE_AFTER_TRAILER

    def drained(self, cycle=None):
        receiving = isinstance(self.current, Packet) and self.current.complete_cycle is None \
            and self.current.dropped is None
        return not self.enabled and self.idle(cycle) and not receiving and self.open_writes == 0

    # replay
    def replay(self, inputs_only):
        self.inputs_only = inputs_only
        trace = self.trace
        events = []

        def add(items, priority, handler):
            for sequence, item in enumerate(items):
                events.append((item[0], priority, sequence, handler, item))
        add([(cycle,) for cycle in trace.resets], P_RESET, self._reset)
        for number, write in enumerate(trace.reg_writes):
            events.append((write[0], P_REG_CHECK, number, self._reg_check, (number,) + tuple(write)))
            events.append((write[1], P_REG_EFFECT, number, self._reg_effect, (number,) + tuple(write)))
        add(trace.volt, P_VOLT, self._volt)
        if not inputs_only:
            add(trace.trig, P_TRIG, self._trig)
            add(trace.aw, P_AW, self._aw)
            add(trace.w, P_W, self._w)
            add(trace.b, P_B, self._b)
            add(trace.ar, P_AR, self._ar)
            add(trace.r, P_R, self._r)
            add(trace.dump, P_DUMP, self._dump_beat)
        events.sort(key=lambda event: event[:3])
        for cycle, priority, sequence, handler, item in events:
            handler(*item)
        if not inputs_only:
            self._finish()

    def _finish(self):
        self._check_room_drops()
        if self.dump is not None:
            self.error(self.dump.trigger_cycle, f"dump {self.dump.sequence} never ended")
        if self.triggers:
            self.error(self.triggers[0][0], f"{len(self.triggers)} queued triggers never gave a dump")
        if self.pairs:
            self.error(self.pairs[0].tag_cycle, f"{len(self.pairs)} reads belong to no dumped packet")
        if self.data_queue or self.tag_queue:
            self.error(0, f"{len(self.data_queue)} data and {len(self.tag_queue)} tag writes were never issued")
        if self.b_count < len(self.bursts):
            self.error(0, f"{len(self.bursts) - self.b_count} write bursts never had a response")

    def _check_room_drops(self):
        """A header finds room unless two packets accepted before it still hold their places at its edge. A packet
        holds its place from its header up to the edge that accepts its last data beat but one on W, or up to the
        header that ends it short, and a reset frees every place."""
        freed = self.model.place_freed
        resets = sorted(self.trace.resets)
        holders = []
        for packet in self.accepted:
            header = packet.header_cycle
            segment = bisect.bisect_right(resets, header)
            holders = [other for other in holders
                       if bisect.bisect_right(resets, other.header_cycle) == segment
                       and not (other.dropped == "short" and other.end_cycle <= header)
                       and (freed.get(other.ordinal) is None or freed[other.ordinal] > header)]
            room = len(holders) < 2
            if room and packet.dropped == "room":
                self.error(header, f"beam {packet.beam} channel {packet.channel} frame {packet.frame} was dropped "
                                   f"for room with {len(holders)} packets holding a place")
            elif not room and packet.dropped != "room":
                self.error(header, f"beam {packet.beam} channel {packet.channel} frame {packet.frame} was kept with "
                                   f"two packets holding a place (headers at clocks "
                                   f"{', '.join(str(other.header_cycle) for other in holders)})")
            if packet.dropped != "room":
                holders.append(packet)

    def _reset(self, cycle):
        if getattr(self, "inputs_only", True) is False and self.dump is not None:
            self.dump = None
        self._reset_state(cycle)

    # registers
    def _reg_decide(self, cycle, address, data, strb):
        name = NAME.get(address & 0xFFC)
        if name is None or name not in WRITABLE:
            return SLVERR
        mask, condition = WRITABLE[name]
        if condition == "drained" and not self.drained(cycle):
            return SLVERR
        if condition == "idle" and not self.idle(cycle):
            return SLVERR
        old = self.registers.get(name, 0)
        value = merge_strobes(old, data, strb)
        if name == "F" and not 2 <= (value & 0x1F) <= 24:
            return SLVERR
        if name == "DELAY_INDEX" and (value & 0xFFFF) >= self.build.channels:
            return SLVERR
        if name == "DELAY_DATA" and strb & 0x7 != 0x7:
            return SLVERR
        if name == "CTRL" and strb & 1 and data & CTRL_ENABLE and not self.enabled and not self.drained(cycle):
            return SLVERR
        return OKAY

    def _reg_check(self, number, accept, response, address, data, strb, resp):
        if self.inputs_only:
            # The first pass has no write responses, so it takes the block's answers, which the second checks
            self.reg_decisions[number] = resp
            return
        decided = self._reg_decide(accept, address, data, strb)
        self.reg_decisions[number] = decided
        if decided == OKAY and WRITABLE[NAME[address & 0xFFC]][1] == "idle":
            self.window_writes[number] = (number, accept, response, address, data, strb, resp)
        if decided != resp:
            name = NAME.get(address & 0xFFC, f"{address:#x}")
            self.error(accept, f"write {name} = {data:#x} (strobes {strb:#x}) answered "
                               f"{'OKAY' if resp == OKAY else 'SLVERR'}, the model gives "
                               f"{'OKAY' if decided == OKAY else 'SLVERR'}")

    def _reg_effect(self, number, accept, cycle, address, data, strb, resp):
        self.window_writes.pop(number, None)
        if self.reg_decisions.pop(number, SLVERR) != OKAY:
            return
        name = NAME[address & 0xFFC]
        mask = WRITABLE[name][0]
        if name == "CTRL":
            if not strb & 1:
                return
            if data & CTRL_CLEAR:
                self.counters = {counter: 0 for counter in COUNTERS}
            self._set_enable(cycle, bool(data & CTRL_ENABLE))
            return
        if name == "IRQ_STATUS":
            cleared = merge_strobes(0, data, strb) & mask
            self.registers[name] &= ~cleared
            self.registers[name] |= self.irq_at.get(cycle, 0) & cleared
            return
        if name == "DELAY_DATA":
            value = merge_strobes(self.model.delays[self.registers["DELAY_INDEX"]] or 0, data, strb) & mask
            self.model.delays[self.registers["DELAY_INDEX"]] = value
            self.registers["DELAY_INDEX"] = (self.registers["DELAY_INDEX"] + 1) % self.build.channels
            return
        self.registers[name] = merge_strobes(self.registers.get(name, 0), data, strb) & mask

    def _set_enable(self, cycle, enable):
        if enable and not self.enabled:
            self.epoch = self.registers["EPOCH"] & 0xFFFF
            for beam in range(self.build.beams):
                self.beams[beam] = BeamState()
                self.history[beam].record(cycle, self.beams[beam])
        if enable != self.enabled:
            self.enable_history.append((cycle, enable))
        self.enabled = enable
        self.registers["CTRL"] = int(enable)

    def read_register(self, address):
        name = NAME.get(address & 0xFFC)
        if name is None:
            return 0, SLVERR
        if name in ("ID", "SIZE0", "SIZE1"):
            return build_values(self.build)[name], OKAY
        if name in self.counters:
            return self.counters[name], OKAY
        if name == "STATUS":
            return (STATUS_IDLE * self.idle() | STATUS_DRAINED * self.drained() | STATUS_ENABLED * self.enabled), OKAY
        if name == "DELAY_DATA":
            if not self.idle():
                return 0, SLVERR
            value = self.model.delays[self.registers["DELAY_INDEX"]]
            return (None if value is None else (value | (0xFF000000 if value >> 23 else 0))), OKAY
        if name == "DATA_BASE_LO":
            return self.registers[name] & ~(self.build.packet_bytes - 1) & 0xFFFFFFFF, OKAY
        return self.registers[name], OKAY

    # voltage stream
    def _volt(self, cycle, tdata, tuser):
        if tuser & 1:
            self._end_packet(cycle)
            self._header(cycle, tdata)
            return
        current = self.current
        if isinstance(current, list):
            # a malformed packet takes its D data beats, and any after them are a stray run
            current.append(tdata)
            if len(current) == self.build.data_beats:
                self.current = None
            return
        if isinstance(current, Packet):
            current.beats.append(tdata)
            if len(current.beats) == self.build.data_beats:
                current.complete_cycle = cycle
                if current.dropped is None and current.ordinal not in self.room:
                    self.data_queue.append(current)
                self.current = None
            return
        if not self.stray:
            self.count("CNT_FRAMING")
            self.stray = True

    def _end_packet(self, cycle):
        current = self.current
        self.stray = False
        if isinstance(current, Packet) and current.complete_cycle is None:
            self.count("CNT_FRAMING")
            if current.end_cycle is None:
                current.end_cycle = cycle
            if current.dropped is None:
                self.open_writes -= 1
            current.dropped = current.dropped or "short"
        self.current = None

    def _header(self, cycle, tdata):
        build = self.build
        index = tdata & MASK64
        channel = (tdata >> 64) & 0xFFFF
        beam = (tdata >> 80) & 0xFF
        restart = (tdata >> 88) & 1
        if beam >= build.beams or channel >= build.channels or index % build.samples:
            self.count("CNT_FRAMING")
            self.current = []
            return
        frame = index >> build.sample_shift
        if not self.enabled:
            self.count("CNT_PKT_IDLE")
            self.current = Packet(-1, beam, channel, frame, index, 0, 0, cycle, 0, 0, dropped="idle",
                                  end_cycle=cycle)
            return
        state = self.beams[beam]
        if not state.live or restart:
            if restart:
                state.restarts = (state.restarts + 1) % 256
            state.live = True
            state.newest = state.start = frame
        elif frame < state.newest - 1:
            self.count("CNT_PKT_LATE")
            self.current = Packet(-1, beam, channel, frame, index, 0, 0, cycle, 0, 0, dropped="late",
                                  end_cycle=cycle)
            return
        elif frame > state.newest:
            if frame > state.newest + 1:
                self.count("CNT_PKT_GAP")
            state.newest = frame
        self.history[beam].record(cycle, state)
        slot = self.slot(beam, channel, frame)
        packet = Packet(self.ordinal, beam, channel, frame, index, state.restarts, self.epoch, cycle,
                        self.data_base() + slot * build.packet_bytes & MASK64, self.tag_base() + slot * 16 & MASK64)
        self.ordinal += 1
        self.accepted.append(packet)
        self.current = packet
        if packet.ordinal in self.room:
            self.count("CNT_PKT_ROOM")
            self.raise_irq(cycle, IRQ_DROP)
            packet.dropped = "room"
            packet.end_cycle = cycle
            return
        self.beam_packets[beam].append(packet)
        self.open_writes += 1

    # writes
    def _aw(self, cycle, address, length, size, burst, ident):
        build = self.build
        if size != 4 or burst != 1 or ident != 0:
            self.error(cycle, f"write burst at {address:#x} has size {size}, burst {burst}, id {ident}")
        if address >> 12 != (address + 16 * (length + 1) - 1) >> 12:
            self.error(cycle, f"write burst at {address:#x} of {length + 1} beats crosses 4 KB")
        if length == build.data_beats - 1 and self.data_queue and self.data_queue[0].address == address \
                and self.data_queue[0].complete_cycle < cycle:
            self.bursts.append(("data", self.data_queue.popleft()))
            return
        if length == 0 and self.tag_queue and self.tag_queue[0][0].tag_address == address \
                and self.tag_queue[0][1] < cycle:
            self.bursts.append(("tag", self.tag_queue.popleft()[0]))
            return
        expected = []
        if self.data_queue:
            expected.append(f"data of beam {self.data_queue[0].beam} channel {self.data_queue[0].channel} frame "
                            f"{self.data_queue[0].frame} at {self.data_queue[0].address:#x}")
        if self.tag_queue:
            expected.append(f"tag at {self.tag_queue[0][0].tag_address:#x}")
        self.error(cycle, f"write burst at {address:#x} of {length + 1} beats, expected "
                          f"{' or '.join(expected) or 'none'}")
        self.bursts.append(("stray", None))

    def _w(self, cycle, data, strb, last):
        self.w_beats.append((cycle, data, strb, last))

    def _b(self, cycle, resp):
        if self.b_count >= len(self.bursts):
            self.error(cycle, "write response with no burst outstanding")
            return
        kind, packet = self.bursts[self.b_count]
        self.b_count += 1
        length = self.build.data_beats if kind == "data" else 1
        beats = self.w_beats[self.w_used:self.w_used + length]
        self.w_used += length
        if kind == "stray":
            return
        expected = packet.beats if kind == "data" else [packet.tag()]
        if len(beats) < length:
            self.error(cycle, f"{kind} write of beam {packet.beam} channel {packet.channel} frame {packet.frame} "
                              f"answered before its {length} data beats")
        if kind == "data" and beats:
            packet.written_cycle = beats[-1][0]
        for number, (beat_cycle, data, strb, last) in enumerate(beats):
            if data != expected[number] or strb != 0xFFFF or last != (number == length - 1):
                self.error(beat_cycle, f"{kind} write beat {number} of beam {packet.beam} channel {packet.channel} "
                                       f"frame {packet.frame}: {data:#034x} strobes {strb:#x} last {last}, "
                                       f"expected {expected[number]:#034x}")
                break
        if resp:
            self.count("CNT_WR_ERR")
            self.raise_irq(cycle, IRQ_ERROR)
        if kind == "data" and not resp:
            self.tag_queue.append((packet, cycle))
            return
        if kind == "tag" and not resp:
            self.count("CNT_PKT")
        packet.end_cycle = cycle
        self.open_writes -= 1

    # reads
    def _ar(self, cycle, address, length, size, burst, ident):
        build = self.build
        if size != 4 or burst != 1 or ident != 0:
            self.error(cycle, f"read burst at {address:#x} has size {size}, burst {burst}, id {ident}")
        frames = 1 << self.f()
        slots = build.beams * frames * build.channels
        if length == 0:
            offset = address - self.tag_base() & MASK64
            slot = offset // 16
            if offset % 16 or slot >= slots:
                self.error(cycle, f"tag read at {address:#x} is outside the tag ring")
            pair = ReadPair(slot, cycle)
            self.pairs.append(pair)
            self.read_targets.append((pair, "tag", 1, False))
            return
        if length == build.data_beats - 1:
            pair = self.pairs[-1] if self.pairs else None
            if pair is None or pair.data_cycle is not None \
                    or address != self.data_base() + pair.slot * build.packet_bytes & MASK64:
                self.error(cycle, f"data read at {address:#x} does not follow the tag read of its slot")
                pair = ReadPair(-1, cycle)
            pair.data_cycle = cycle
            self.read_targets.append((pair, "data", build.data_beats, False))
            return
        self.error(cycle, f"read burst at {address:#x} of {length + 1} beats is neither a tag nor a packet")
        self.read_targets.append((ReadPair(-1, cycle), "stray", length + 1, False))

    def _r(self, cycle, data, resp, last):
        if not self.read_targets:
            self.error(cycle, "read data with no read outstanding")
            return
        pair, kind, left, burst_error = self.read_targets[0]
        left -= 1
        burst_error = burst_error or bool(resp)
        if (left == 0) != bool(last):
            self.error(cycle, f"rlast is {last} with {left} beats of the {kind} read left")
        if kind == "tag":
            pair.tag_beat = data
        elif kind == "data":
            pair.data_beats.append(data)
        if left:
            self.read_targets[0] = (pair, kind, left, burst_error)
            return
        self.read_targets.popleft()
        if burst_error:
            pair.error = True
            self.count("CNT_RD_ERR")
            self.raise_irq(cycle, IRQ_ERROR)
        if kind == "data":
            pair.done_cycle = cycle

    # frame state
    def expired(self, state, frame):
        return state.live and (frame < state.start or state.newest - frame > (1 << self.f()) - 1)

    def landed(self, beam, frame, cycle, responses=None):
        """Whether the frame had landed by the headers accepted before cycle and the write responses before
        responses, which is cycle when not given. A packet cut short ends at a header."""
        if beam >= self.build.beams:
            return False
        responses = cycle if responses is None else responses
        state = self.history[beam].before(cycle)
        if not state.live or state.newest < frame + 2:
            return False
        for packet in self.beam_packets[beam]:
            if packet.header_cycle >= cycle or packet.frame > frame:
                continue
            ended_before = cycle if packet.dropped == "short" else responses
            if packet.end_cycle is None or packet.end_cycle >= ended_before:
                return False
        return True

    def landed_between(self, beam, frame, low, high):
        """Whether the frame had landed at some clock in [low, high], for a decision that the ports show only as
        a range of clocks."""
        times = {low, high} | set(self.history[beam].changes(low, high))
        times |= {packet.end_cycle + 1 for packet in self.beam_packets[beam]
                  if packet.end_cycle is not None and low <= packet.end_cycle + 1 <= high}
        return any(self.landed(beam, frame, time) for time in times if low <= time <= high)

    def _prune(self, horizon):
        for beam in range(self.build.beams):
            packets = self.beam_packets[beam]
            if len(packets) > 256:
                self.beam_packets[beam] = [packet for packet in packets
                                           if packet.end_cycle is None or packet.end_cycle >= horizon]

    def possible_states(self, dump, beam, frame, low, high):
        """States a packet that was not read can have, over every clock in [low, high) the reader could have
        decided at."""
        history = self.history[beam]
        times = {low, high - 1} | set(history.changes(low, high))
        for packet in self.beam_packets[beam]:
            if packet.end_cycle is not None and low <= packet.end_cycle + 1 < high:
                times.add(packet.end_cycle + 1)
        times |= {changed + 1 for changed, _ in self.enable_history if low <= changed + 1 < high}
        times = sorted(time for time in times if low <= time < high)
        wait_limit = dump.wait_limit
        states = set()
        for position, time in enumerate(times):
            state = history.before(time)
            if self.expired(state, frame):
                states.add(EXPIRED)
                continue
            if self.landed(beam, frame, time):
                continue
            if not self.enabled_before(time):
                states.add(UNWRITTEN)
                continue
            landing = next((later for later in times[position + 1:] if self.landed(beam, frame, later)), None)
            disabled = any(not self.enabled_before(later) for later in times[position + 1:]
                           if landing is None or later <= landing)
            if landing is None or disabled or dump.start_low + wait_limit < landing + SLACK:
                states.add(UNWRITTEN)
        return states

    def first_packet_state(self, dump, beam, frame):
        """State of the first packet of a dump that started from idle, from its tests at their exact clocks, READ
        when a test finds the frame landed and reads it, or None past a bound of tests, for a limit too long to step
        through."""
        test = dump.trigger_cycle + FIRST_TEST[self.build.name]
        limit_out = test + dump.wait_limit + WAIT_LIMIT_AFTER
        for _ in range(100000):
            if self.expired(self.history[beam].before(test - HEADER_SEEN + 1), frame):
                return EXPIRED
            if self.landed(beam, frame, test - LANDING_HEADER_SEEN + 1, test - RESPONSE_SEEN + 1):
                return READ
            if not self.enabled_before(test) or test >= limit_out:
                return UNWRITTEN
            test += WAIT_TEST_PERIOD
        return None

    # triggers and dumps
    def _trig(self, cycle, tdata, tlast):
        if self.trigger_words is None:
            if tlast:
                self._drop_trigger(cycle)
            else:
                self.trigger_words = tdata
            return
        word0 = self.trigger_words
        self.trigger_words = None
        if not tlast:
            self._drop_trigger(cycle)
            return
        trigger = Trigger(word0, tdata)
        if not self.enabled or trigger.beam >= self.build.beams:
            self._drop_trigger(cycle)
            return
        self.count("CNT_TRIG")
        self.triggers.append((cycle, trigger))

    def _drop_trigger(self, cycle):
        self.count("CNT_TRIG_DROP")
        self.raise_irq(cycle, IRQ_DROP)

    def _dump_beat(self, cycle, tdata, tuser, tlast):
        dump = self.dump
        if dump is None:
            self._start_dump(cycle, tdata, tuser, tlast)
            return
        if dump.stage == "header1":
            expected = dump.sequence | dump.plan.t << 64
            self._expect(cycle, tuser, KIND_HEADER, tlast, tdata, expected, "second header beat")
            dump.stage = "packet" if dump.packets else "trailer"
            return
        if dump.stage == "data":
            expected = dump.data_expected.pop(0)
            self._expect(cycle, tuser, KIND_DATA, tlast, tdata, expected, "data beat")
            if not dump.data_expected:
                dump.stage = "packet" if dump.position < len(dump.packets) else "trailer"
            return
        if dump.stage == "packet":
            self._packet_beat(cycle, dump, tdata, tuser, tlast)
            return
        counts = dump.counts
        expected = counts[0] | counts[1] << 16 | counts[2] << 32 | counts[3] << 48 | counts[4] << 64 \
            | int(dump.plan.cut) << 80 | dump.sequence << 96
        if tuser != KIND_TRAILER or not tlast or tdata != expected:
            self.error(cycle, f"trailer of dump {dump.sequence}: kind {tuser} last {tlast} {tdata:#034x}, expected "
                              f"{expected:#034x}")
        self.count("CNT_DUMP")
        if dump.plan.cut:
            self.count("CNT_CUT")
        self.raise_irq(cycle, IRQ_DUMP)
        self.finished_dumps.append(dump)
        self.sequence = (self.sequence + 1) & 0xFFFFFFFF
        self.dump = None
        self.dump_closed = cycle

    def _start_dump(self, cycle, tdata, tuser, tlast):
        if not self.triggers:
            self.error(cycle, f"dump beat of kind {tuser} with no trigger queued")
            return
        trigger_cycle, trigger = self.triggers.popleft()
        # A window write accepted at or before the trigger's edge is applied before its dump starts, even when its
        # response comes later
        for write in sorted(self.window_writes.values(), key=lambda write: write[1]):
            if write[1] <= trigger_cycle:
                self._reg_effect(*write)
        registers = self.registers
        offset = registers["OFFSET_HI"] << 32 | registers["OFFSET_LO"]
        try:
            plan = plan_dump(self.build, trigger, registers["RATIO"], offset, registers["PRE"], registers["POST"],
                             self.model.delays)
        except ValueError as problem:
            self.error(cycle, f"dump with an unwritten delay table: {problem}")
            return
        start_low = max(trigger_cycle + 1, self.last_decided) - SLACK
        dump = Dump(plan, self.sequence, trigger_cycle, start_low, plan.packets(), decided_low=start_low)
        dump.wait_limit = registers["WAIT_LIMIT"]
        dump.from_idle = self.dump_closed is None or trigger_cycle >= self.dump_closed + IDLE_AFTER_TRAILER
        self.dump = dump
        self._prune(start_low - 1)
        self._expect(cycle, tuser, KIND_HEADER, tlast, tdata, trigger.word0 | trigger.word1 << 64, "first header beat")

    def _expect(self, cycle, kind, expected_kind, last, data, expected, what):
        if kind != expected_kind or last or data != expected:
            self.error(cycle, f"{what} of dump {self.dump.sequence}: kind {kind} last {last} {data:#034x}, "
                              f"expected kind {expected_kind} {expected:#034x}")

    def _packet_beat(self, cycle, dump, tdata, tuser, tlast):
        build = self.build
        if tuser == KIND_TRAILER:
            self.error(cycle, f"dump {dump.sequence} ends after {dump.position} of its {len(dump.packets)} packets")
            dump.stage = "trailer"
            self._dump_beat(cycle, tdata, tuser, tlast)
            return
        beam, channel, frame = dump.packets[dump.position]
        dump.position += 1
        index = frame * build.samples & MASK64
        seen_state = (tdata >> 88) & 0x7
        seen_name = STATE_NAMES[seen_state] if seen_state < 5 else f"state {seen_state}"
        fields = index | channel << 64 | beam << 80
        if tuser != KIND_PACKET or tlast or tdata & ~(0x7 << 88) != fields:
            self.error(cycle, f"packet beat of dump {dump.sequence}: kind {tuser} last {tlast} {tdata:#034x}, "
                              f"expected beam {beam} channel {channel} frame {frame} ({fields:#034x})")
        slot = self.slot(beam, channel, frame)
        pair = self.pairs[0] if self.pairs else None
        data = []
        exact = dump.from_idle and dump.position == 1
        if pair is not None and pair.slot == slot and seen_state != UNWRITTEN:
            self.pairs.popleft()
            # A read after the limit ran out is wrong. One decided while the frame state said expired is tested
            # again at its last beat, and the rules below give it expired.
            if exact and self.first_packet_state(dump, beam, frame) == UNWRITTEN:
                self.error(pair.tag_cycle, f"read of beam {beam} channel {channel} frame {frame}, the first packet "
                                           f"of dump {dump.sequence}, after its wait limit ran out")
            if not self.landed_between(beam, frame, dump.decided_low, pair.tag_cycle):
                self.error(pair.tag_cycle, f"read of beam {beam} channel {channel} frame {frame} issued before "
                                           "the frame landed")
            states = self._read_states(cycle, dump, pair, beam, channel, frame)
            if len(states) > 1:
                self.ambiguous.append((cycle, beam, channel, frame, sorted(states), seen_state))
            state = seen_state if seen_state in states else min(states)
            if state != seen_state:
                self.error(cycle, f"dump {dump.sequence} beam {beam} channel {channel} frame {frame} is "
                                  f"{seen_name} after its read, the model gives "
                                  f"{' or '.join(STATE_NAMES[state] for state in sorted(states))}")
            data = pair.data_beats
        else:
            decided = self.first_packet_state(dump, beam, frame) if exact else None
            if decided is None:
                states = self.possible_states(dump, beam, frame, dump.decided_low, cycle)
            else:
                states = set() if decided == READ else {decided}
            if len(states) > 1:
                self.ambiguous.append((cycle, beam, channel, frame, sorted(states), seen_state))
            if seen_state in states:
                state = seen_state
            else:
                choices = ", ".join(STATE_NAMES[state] for state in sorted(states)) or "a read"
                self.error(cycle, f"dump {dump.sequence} beam {beam} channel {channel} frame {frame} is "
                                  f"{seen_name} without a read, the model allows {choices}")
                state = min(states) if states else seen_state
        if state < 5:
            dump.counts[state] += 1
            self.count(STATE_COUNTERS[state])
        if state == VALID and data:
            dump.data_expected = list(data)
            dump.stage = "data"
        else:
            dump.stage = "packet" if dump.position < len(dump.packets) else "trailer"

    def _read_states(self, cycle, dump, pair, beam, channel, frame):
        if pair.done_cycle is None or pair.done_cycle >= cycle:
            self.error(cycle, f"packet beat of beam {beam} channel {channel} frame {frame} before its read ended")
            return {READ_ERROR}
        history = self.history[beam]
        at_end = history.before(pair.done_cycle)
        # The reader takes the restart count when it decides to read, which the ports show only as a range of
        # clocks ending at the tag read's issue. A restart inside that range allows either count.
        counts = {history.before(time).restarts for time in [dump.decided_low, pair.tag_cycle]
                  + history.changes(dump.decided_low, pair.tag_cycle)}
        states = set()
        for restarts in counts:
            if self.expired(at_end, frame) or at_end.restarts != restarts:
                states.add(EXPIRED)
            elif pair.error:
                states.add(READ_ERROR)
            else:
                expected = (frame * self.build.samples & MASK64) | channel << 64 | beam << 80 | self.epoch << 88 \
                    | restarts << 104 | TAG_MAGIC << 112
                states.add(VALID if pair.tag_beat == expected else MISSING)
        return states
