"""Expected behaviour of the ring-buffer controller's write half, from the interface specification.

The model follows the stream as accepted at the port, one clock edge at a time, and keeps the
frame state of every beam, the packets in flight and the writes each must cause.
"""

import re
from dataclasses import dataclass, field
from pathlib import Path

MASK64 = (1 << 64) - 1
TAG_MAGIC = 0x5654


def read_build(name):
    """Sizes of one build, read from its include file"""
    text = (Path(__file__).resolve().parents[3] / "rtl" / name / "mfb_vrb_build.vh").read_text()
    sizes = {key: int(value) for key, value in re.findall(r"localparam (\w+) = (\d+);", text)}
    return Build(beams=sizes["VRB_BEAMS"], channels=sizes["VRB_CHANNELS"], samples=sizes["VRB_SAMPLES"],
                 wr_packets=sizes["VRB_WR_PACKETS"])


@dataclass
class Build:
    beams: int
    channels: int
    samples: int
    wr_packets: int

    @property
    def beats(self):
        return self.samples * 4 // 16

    @property
    def packet_bytes(self):
        return self.samples * 4

    @property
    def frame_bits(self):
        return 64 - (self.samples.bit_length() - 1)


@dataclass
class Config:
    f: int
    data_base: int
    tag_base: int
    epoch: int


@dataclass
class Packet:
    beam: int
    channel: int
    frame: int
    restarts: int
    accepted: int
    beats: list = field(default_factory=list)
    room_checked: bool = False
    dropped: bool = False
    ended: bool = False


@dataclass
class BeamState:
    live: bool = False
    newest: int = 0
    start: int = 0
    restarts: int = 0

    def copy(self):
        return BeamState(self.live, self.newest, self.start, self.restarts)


def slot_of(build, config, beam, frame, channel):
    return (beam * (1 << config.f) + frame % (1 << config.f)) * build.channels + channel


def data_address(build, config, packet):
    slot = slot_of(build, config, packet.beam, packet.frame, packet.channel)
    return (config.data_base + slot * build.packet_bytes) & MASK64


def tag_address(build, config, packet):
    slot = slot_of(build, config, packet.beam, packet.frame, packet.channel)
    return (config.tag_base + slot * 16) & MASK64


def tag_word(build, config, packet):
    return (packet.frame * build.samples | packet.channel << 64 | packet.beam << 80 | config.epoch << 88
            | packet.restarts << 104 | TAG_MAGIC << 112)


def header_beat(beam, channel, index, restart=False):
    return (index & MASK64) | (channel & 0xFFFF) << 64 | (beam & 0xFF) << 80 | int(restart) << 88


class WriteHalfModel:
    """Frame state, framing, packets in flight and counters of the write half"""

    def __init__(self, build, config):
        self.build = build
        self.config = config
        self.beams = [BeamState() for _ in range(build.beams)]
        self.shown = [BeamState() for _ in range(build.beams)]
        self.shown_edge = 0
        self.fresh_edge = {}
        self.counts = {name: 0 for name in ("framing", "room", "late", "gap", "idle", "pkt", "err")}
        # After reset no packet is open, so a data beat starts a stray run
        self.current = None
        self.current_well = False
        self.current_beats = build.beats
        self.stray = False
        self.in_flight = []
        self.complete = []
        self.room_pending = []

    # Stream, one accepted beat at a time
    def header(self, edge, data, enable):
        build = self.build
        beam = (data >> 80) & 0xFF
        channel = (data >> 64) & 0xFFFF
        index = data & MASK64
        restart = bool((data >> 88) & 1)
        self.end_packet(edge)
        self.current = None
        self.current_beats = 0
        self.stray = False
        well = beam < build.beams and channel < build.channels and index % build.samples == 0
        self.current_well = well
        if not well:
            self.counts["framing"] += 1
            return
        if not enable:
            self.counts["idle"] += 1
            return
        state = self.beams[beam]
        frame = index // build.samples
        if not state.live or restart:
            self.fresh_edge[beam] = edge
            state.restarts = (state.restarts if state.live else 0) + int(restart)
            state.restarts %= 256
            state.live = True
            state.newest = state.start = frame
        elif frame < state.newest - 1:
            self.counts["late"] += 1
            return
        elif frame > state.newest:
            if frame > state.newest + 1:
                self.counts["gap"] += 1
            state.newest = frame
        packet = Packet(beam, channel, frame, state.restarts, edge)
        self.current = packet
        self.in_flight.append(packet)
        self.room_pending.append((edge + 2, packet))

    def data(self, edge, data):
        if self.stray:
            return
        if self.current_beats >= self.build.beats:
            self.counts["framing"] += 1
            self.stray = True
            return
        self.current_beats += 1
        if self.current is not None:
            self.current.beats.append(data)
            if self.current_beats == self.build.beats and not self.current.dropped:
                self.complete.append(self.current)
                self.current = None

    def end_packet(self, edge):
        """A header ends the packet being received, short if it lacks beats"""
        if self.stray or self.current_beats >= self.build.beats:
            return
        if self.current_well:
            self.counts["framing"] += 1
        if self.current is not None and not self.current.dropped:
            self.current.dropped = True
            self.current.ended = True

    def room_drop(self, edge, dropped):
        """The DUT's room verdict for the header accepted two edges ago"""
        while self.room_pending and self.room_pending[0][0] <= edge:
            due, packet = self.room_pending.pop(0)
            if due == edge and dropped:
                self.counts["room"] += 1
                packet.dropped = True
                packet.ended = True
                if packet in self.complete:
                    self.complete.remove(packet)
                if self.current is packet:
                    self.current = None
                dropped = False
        return dropped

    def snapshot(self, edge):
        """The frame state as the reader sees it in the next clock: every header before this edge"""
        self.shown = [state.copy() for state in self.beams]
        self.shown_edge = edge - 1

    # Landed frames, exactly as defined, from the headers shown and the packets not yet ended. A
    # fresh start withdraws them already at the edge that accepts its header.
    def landed(self, beam):
        state = self.shown[beam]
        if not state.live or self.fresh_edge.get(beam) == self.shown_edge + 1:
            return None
        waiting = [p.frame for p in self.in_flight
                   if p.beam == beam and not p.ended and p.accepted <= self.shown_edge]
        limit = state.newest - 2
        if waiting:
            limit = min(limit, min(waiting) - 1)
        return limit if limit >= state.start else None

    def open_only(self, beam):
        """Every packet the beam still waits for is of one of its open frames and of its current start"""
        state = self.shown[beam]
        fresh = self.fresh_edge.get(beam, 0)
        return all(p.frame >= state.newest - 1 and p.accepted >= fresh
                   for p in self.in_flight if p.beam == beam and not p.ended and p.accepted <= self.shown_edge)

    def retire_ended(self):
        self.in_flight = [p for p in self.in_flight if not p.ended]
