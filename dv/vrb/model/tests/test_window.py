"""Window arithmetic against the worked example and the edges of its ranges."""

import re
from pathlib import Path

import pytest

from mfb_vrb_model import Trigger, VrbBuild, channel_window, make_word1, plan_dump, reference_sample

ROOT = Path(__file__).resolve().parents[4]


def test_worked_example():
    build = VrbBuild.small()
    trigger = Trigger(1000, make_word1(level=3, trial=0, beam=0, fraction=8))
    t = reference_sample(trigger.toa, 0x200, 0)
    assert t == 2001
    assert channel_window(build, t, 0, 0, 0x200, 3, 8, 8) == (124, 3, False)


def test_delay_rounds_toward_minus_infinity():
    build = VrbBuild.small()
    # trial 3 times -1.5 samples is -4.5, which floors to -5
    delay = (-0x180) & 0xFFFFFF
    first, count, cut = channel_window(build, 1000, 3, delay, 0x100, 0, 0, 0)
    assert (first, count) == (995 // 16, 1)


def test_window_clamps_at_both_ends():
    build = VrbBuild.small()
    assert channel_window(build, 5, 0, 0, 0x100, 0, 100, 0) == (0, 1, False)
    top = (1 << 64) - 3
    first, count, cut = channel_window(build, top, 0, 0, 0x100, 0, 0, 100)
    assert first == top >> 4 and first + count - 1 == ((1 << 64) - 1) >> 4


def test_long_window_is_cut():
    build = VrbBuild.small()
    first, count, cut = channel_window(build, 1000, 0, 0, 0x100, 0, 0, 16 * 20)
    assert (first, count, cut) == (1000 // 16, build.max_packets, True)
    assert not channel_window(build, 1000, 0, 0, 0x100, 0, 0, 16 * build.max_packets - 1 - 1000 % 16)[2]


def test_wide_pulse_window_is_centred():
    build = VrbBuild.large()
    # Level 5 at RATIO 8 is a 256-sample pulse, so the window reaches 128 samples before the centre
    first, count, cut = channel_window(build, 10_000, 0, 0, 8 << 8, 5, 32, 32)
    assert first == (10_000 - 128 - 32) // 64 and first + count - 1 == (10_000 + 128 + 32) // 64


def test_plan_visits_channels_in_order():
    build = VrbBuild.small()
    delays = [16 * channel << 8 for channel in range(build.channels)]
    plan = plan_dump(build, Trigger(100, make_word1(0, 1, 1)), 0x100, 0, 0, 0, delays)
    packets = plan.packets()
    assert [channel for _, channel, _ in packets] == list(range(build.channels))
    assert [frame for _, _, frame in packets] == [(100 + 16 * channel) // 16 for channel in range(build.channels)]
    assert {beam for beam, _, _ in packets} == {1}


@pytest.mark.parametrize("name", ["small", "large"])
def test_sizes_match_the_build_files(name):
    text = (ROOT / "rtl" / name / "mfb_vrb_build.vh").read_text()
    values = {key: int(value) for key, value in re.findall(r"localparam (\w+) = (\d+);", text)}
    build = VrbBuild.named(name)
    assert values["VRB_BEAMS"] == build.beams
    assert values["VRB_CHANNELS"] == build.channels
    assert values["VRB_SAMPLES"] == build.samples
    assert values["VRB_TRIG_DEPTH"] == build.trigger_queue
    assert values["VRB_MAX_PACKETS"] == build.max_packets
    assert values["VRB_RD_PACKETS"] == build.read_ahead
