"""Beats of the input stream."""

MASK64 = (1 << 64) - 1


def header_beat(beam, trial, index, first=False):
    tuser = 1 | (beam & 0x7) << 1 | (trial & 0x3FF) << 4 | int(first) << 14
    return index & MASK64, tuser, False


def data_beats(samples):
    beats = []
    for start in range(0, len(samples), 4):
        tdata = 0
        for lane, value in enumerate(samples[start:start + 4]):
            tdata |= (int(value) & 0xFFFF) << (16 * lane)
        beats.append((tdata, 0, start + 4 >= len(samples)))
    return beats


def block_beats(beam, trial, index, samples, first=False):
    """Header and data beats of one series-block as (tdata, tuser, tlast)."""
    return [header_beat(beam, trial, index, first)] + data_beats(samples)
