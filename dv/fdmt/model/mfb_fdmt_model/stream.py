"""Beats of the input spectra and the output blocks."""

from dataclasses import dataclass

import numpy as np

HEADER = 1
RESTART = 1 << 4
FIRST_BLOCK = 1 << 14
MASK64 = (1 << 64) - 1


def spectrum_beats(beam, index, values, restart=False):
    """(tdata, tuser, tlast) of one spectrum: its header and N_f/8 beats of eight 8-bit channels."""
    beats = [(index & MASK64, HEADER | beam << 1 | (RESTART if restart else 0), 0)]
    values = np.asarray(values, dtype=np.uint8)
    words = values.reshape(-1, 8).view("<u8").ravel()
    for number, word in enumerate(words):
        beats.append((int(word), 0, int(number == len(words) - 1)))
    return beats


def unpack_channels(tdata):
    return [(tdata >> (8 * lane)) & 0xFF for lane in range(8)]


@dataclass
class OutputHeader:
    index: int
    beam: int
    trial: int
    first: bool

    @classmethod
    def decode(cls, tdata, tuser):
        return cls(tdata, tuser >> 1 & 0x7, tuser >> 4 & 0x3FF, bool(tuser & FIRST_BLOCK))


def unpack_samples(tdata):
    """Four 16-bit signed samples of one output data beat."""
    samples = []
    for lane in range(4):
        value = (tdata >> (16 * lane)) & 0xFFFF
        samples.append(value - 0x10000 if value & 0x8000 else value)
    return samples


def block_beats(index, beam, trial, first, samples):
    """Beats of one output block in the bank's input format, for a model of the far end."""
    beats = [(index & MASK64, HEADER | beam << 1 | trial << 4 | (FIRST_BLOCK if first else 0), 0)]
    words = np.asarray(samples, dtype=np.int16).reshape(-1, 4).view("<u8").ravel()
    for number, word in enumerate(words):
        beats.append((int(word), 0, int(number == len(words) - 1)))
    return beats
