"""Expected behaviour of the FDMT input unit, followed one clock edge at a time.

A header or data beat taken at one edge is decided at the next, with the enable and FIFO room of
that clock, which is the unit's documented timing. The model keeps every beam's continuity state,
the spectra in the FIFO and the two mask banks, and lists what the tree and the counters must see.
"""

import re
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

MASK64 = (1 << 64) - 1
COUNTERS = ("spectra", "restart", "gap", "short", "long", "range", "discard", "overflow")


def read_build(name):
    """Sizes of one build, read from its include file"""
    text = (Path(__file__).resolve().parents[3] / "rtl" / name / "mfb_fdmt_build.vh").read_text()
    sizes = {key: int(value) for key, value in re.findall(r"localparam (\w+) = (\d+);", text)}
    return Build(beams=sizes["FDMT_BEAMS"], channels=sizes["FDMT_CHANNELS"], block=sizes["FDMT_BLOCK"])


@dataclass
class Build:
    beams: int
    channels: int
    block: int

    @property
    def beats(self):
        return self.channels // 8

    @property
    def slots(self):
        """Whole spectra that the input FIFO holds"""
        return self.beams + 1


@dataclass
class Spectrum:
    beam: int
    index: int
    restart: bool
    bank: int
    beats: list
    count: int = -1
    values: list = field(default_factory=list)


@dataclass
class Sample:
    """Inputs of the unit as one clock edge samples them"""
    enable: int
    beams: int
    fill: int
    take: bool = False
    header: bool = False
    tdata: int = 0
    tuser: int = 0
    tlast: int = 0
    freed: bool = False
    mask_we: int = 0
    mask_waddr: int = 0
    mask_wdata: int = 0
    mask_wstrb: int = 15
    swap: int = 0


class InModel:
    def __init__(self, build):
        self.build = build
        self.block_shift = build.block.bit_length() - 1
        self.count = {name: 0 for name in COUNTERS}
        self.used = 0
        self.live = [False] * build.beams
        self.lost = [False] * build.beams
        self.newest = [0] * build.beams
        self.header = None
        self.beat = None
        self.extra = False
        self.stray = False
        self.rx_state = "idle"
        self.rx_beat = 0
        self.open = None
        self.admitted = False
        self.discarding = False
        self.bank = 0
        self.pending = False
        self.swap_at = 0
        self.any_admitted = False
        self.boundary = 0
        self.masks = [[0] * build.channels, [0] * build.channels]
        self.fifo = deque()
        self.admits = []
        self.swaps = []
        self.swaps_done = 0

    def close(self, count, fill):
        spectrum = self.open
        self.open = None
        spectrum.count = count
        values = []
        for beat in range(self.build.beats):
            if beat < count:
                values.extend(spectrum.beats[beat])
            else:
                values.extend([fill] * 8)
        spectrum.values = values
        if count != self.build.beats:
            self.count["short"] += 1

    def edge(self, s):
        build = self.build
        enable = bool(s.enable)
        inactive = 1 - self.bank

        # Swap request of this clock, decided against the spectra admitted before it
        request = bool(s.swap) and not self.pending
        at_once = request and (not enable or not self.any_admitted)
        fixes = request and not at_once
        swap_at_request = (self.boundary << self.block_shift) & MASK64 if self.any_admitted else 0
        swap_at_now = self.swap_at if self.pending else swap_at_request

        # Counted framing events of the beat taken at the last edge
        if enable and ((self.extra and self.admitted) or (self.stray and not self.discarding)):
            self.count["long"] += 1
        self.extra = self.stray = False

        # Data beat taken at the last edge
        if self.beat is not None:
            number, data, end, masks = self.beat
            self.beat = None
            if self.open is not None and enable:
                bits = masks[self.open.bank]
                lanes = [(data >> (8 * lane)) & 0xFF for lane in range(8)]
                self.open.beats[number] = [s.fill if (bits >> lane) & 1 else lanes[lane] for lane in range(8)]
                self.open.count += 1
                if end:
                    self.close(number + 1, s.fill)

        # A header or the disable ends an open spectrum short
        if self.open is not None and (self.header is not None or not enable):
            self.close(self.open.count, s.fill)

        # Header taken at the last edge
        admitted = None
        if self.header is not None:
            beam, index, flag, in_range = self.header
            self.header = None
            if not enable:
                self.count["discard"] += 1
            elif not in_range:
                self.count["range"] += 1
            elif self.used == build.slots:
                self.count["overflow"] += 1
                self.lost[beam] = True
            else:
                follows = index == self.newest[beam] + 1
                restart = not self.live[beam] or flag or self.lost[beam] or not follows
                self.count["spectra"] += 1
                self.count["restart"] += int(restart)
                self.count["gap"] += int(self.live[beam] and not follows)
                lands = (self.pending or fixes) and index >= swap_at_now
                bank = self.bank ^ int(lands or at_once)
                admitted = Spectrum(beam, index, restart, bank, [None] * build.beats, count=0)
                self.live[beam] = True
                self.lost[beam] = False
                self.newest[beam] = index
                self.fifo.append(admitted)
                self.admits.append(admitted)
            self.admitted = admitted is not None
            self.discarding = admitted is None
        if admitted is not None:
            self.open = admitted
            self.used += 1
        if s.freed:
            self.used -= 1
        if not enable:
            self.live = [False] * build.beams
            self.lost = [False] * build.beams

        # Mask swap
        lands = admitted is not None and (self.pending or fixes) and admitted.index >= swap_at_now
        if fixes:
            self.swap_at = swap_at_request
            self.swaps.append(swap_at_request)
        if at_once or lands or (self.pending and not enable):
            self.bank ^= 1
            self.pending = False
            self.swaps_done += 1
        elif fixes:
            self.pending = True
        if not enable:
            self.any_admitted = False
        elif admitted is not None:
            self.any_admitted = True
            self.boundary = (admitted.index >> self.block_shift) + 1

        # Beats taken at this edge, with the mask bits as they stand before this edge's write
        if s.take:
            if s.header:
                beam = (s.tuser >> 1) & 7
                in_range = beam < s.beams and beam < build.beams
                self.header = (beam, s.tdata, bool((s.tuser >> 4) & 1), in_range)
                self.rx_state = "data"
                self.rx_beat = 0
            elif self.rx_state == "data":
                number = self.rx_beat
                masks = [sum(self.masks[bank][8 * number + lane] << lane for lane in range(8)) for bank in (0, 1)]
                end = bool(s.tlast) or number == build.beats - 1
                self.beat = (number, s.tdata, end, masks)
                self.rx_beat += 1
                if s.tlast:
                    self.rx_state = "idle"
                elif number == build.beats - 1:
                    self.rx_state = "full"
            elif self.rx_state == "full":
                self.extra = True
                self.rx_state = "drop"
            elif self.rx_state == "idle":
                self.stray = True
                self.rx_state = "drop"

        # Mask write on the inactive bank
        if s.mask_we:
            for bit in range(32):
                if (s.mask_wstrb >> (bit // 8)) & 1:
                    self.masks[inactive][32 * s.mask_waddr + bit] = (s.mask_wdata >> bit) & 1

    def inactive_word(self, word):
        bank = 1 - self.bank
        return sum(self.masks[bank][32 * word + bit] << bit for bit in range(32))
