"""Window arithmetic: from a trigger and the window registers to one frame range per channel."""

from dataclasses import dataclass

MASK64 = (1 << 64) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Trigger:
    word0: int
    word1: int

    @property
    def toa(self):
        return (self.word0 << 4) | (self.word1 & 0xF)

    @property
    def level(self):
        return (self.word1 >> 24) & 0x7

    @property
    def trial(self):
        return (self.word1 >> 40) & 0x3FF

    @property
    def beam(self):
        return (self.word1 >> 50) & 0x7


def make_word1(level, trial, beam, fraction=0, other=0):
    return (other & ~((0xF) | (0x7 << 24) | (0x3FF << 40) | (0x7 << 50))) | (fraction & 0xF) | (level & 0x7) << 24 \
        | (trial & 0x3FF) << 40 | (beam & 0x7) << 50


def reference_sample(toa, ratio, offset):
    return ((toa * ratio) >> 12) + offset & MASK64


def channel_window(build, t, trial, delay, ratio, level, pre, post):
    """First frame, frame count and cut flag of one channel's window."""
    centre = t + ((trial * signed(delay, 24)) >> 8) & MASK64
    half = ((ratio << level) >> 8) // 2
    first = max(centre - half - pre, 0)
    last = min(centre + half + post, MASK64)
    first_frame = first >> build.sample_shift
    count = (last >> build.sample_shift) - first_frame + 1
    if count > build.max_packets:
        return first_frame, build.max_packets, True
    return first_frame, count, False


@dataclass
class DumpPlan:
    trigger: Trigger
    t: int
    windows: list  # (channel, first frame, count)
    cut: bool

    def packets(self):
        return [(self.trigger.beam, channel, first + step)
                for channel, first, count in self.windows for step in range(count)]


def plan_dump(build, trigger, ratio, offset, pre, post, delays):
    t = reference_sample(trigger.toa, ratio, offset)
    windows = []
    cut = False
    for channel in range(build.channels):
        if delays[channel] is None:
            raise ValueError(f"delay of channel {channel} was never written")
        first, count, channel_cut = channel_window(build, t, trigger.trial, delays[channel], ratio, trigger.level,
                                                   pre, post)
        windows.append((channel, first, count))
        cut |= channel_cut
    return DumpPlan(trigger, t, windows, cut)
