"""Window arithmetic of the ring-buffer controller's Windows section, in exact integers."""

from dataclasses import dataclass

MASK64 = (1 << 64) - 1


@dataclass(frozen=True)
class Build:
    beams: int
    channels: int
    samples: int
    depth: int
    maxp: int
    data_beats: int


BUILDS = {
    "small": Build(beams=2, channels=16, samples=16, depth=4, maxp=8, data_beats=4),
    "large": Build(beams=8, channels=1024, samples=64, depth=16, maxp=32, data_beats=16),
}


def build_of(channel_width):
    """The build is told apart by the width of its channel numbers."""
    return BUILDS["large"] if channel_width == 10 else BUILDS["small"]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass(frozen=True)
class Window:
    channel: int
    frame: int
    frames: int
    cut: bool
    last: bool


def trigger_fields(word0, word1):
    return {
        "toa": word0 * 16 + (word1 & 0xF),
        "level": (word1 >> 24) & 0x7,
        "trial": (word1 >> 40) & 0x3FF,
        "beam": (word1 >> 50) & 0x7,
    }


def reference_time(word0, word1, ratio, offset):
    toa = trigger_fields(word0, word1)["toa"]
    return ((toa * ratio) // (1 << 12) + offset) & MASK64


def channel_ends(build, word0, word1, ratio, offset, pre, post, delays):
    """Reference time, and each channel's window ends before clamping"""
    fields = trigger_fields(word0, word1)
    t = reference_time(word0, word1, ratio, offset)
    width = (ratio * (1 << fields["level"])) // (1 << 8)
    ends = []
    for channel in range(build.channels):
        # Python's floor division rounds toward minus infinity, as the specification asks
        centre = (t + (fields["trial"] * signed(delays[channel], 24)) // (1 << 8)) & MASK64
        ends.append((centre - width // 2 - pre, centre + width // 2 + post))
    return t, ends


def windows(build, word0, word1, ratio, offset, pre, post, delays):
    """Every channel's window, in channel order"""
    t, ends = channel_ends(build, word0, word1, ratio, offset, pre, post, delays)
    out = []
    for channel, (first, last) in enumerate(ends):
        first = max(first, 0)
        last = min(last, MASK64)
        frame_first = first // build.samples
        count = last // build.samples - frame_first + 1
        cut = count > build.maxp
        out.append(Window(channel, frame_first, min(count, build.maxp), cut,
                          channel == build.channels - 1))
    return t, out
