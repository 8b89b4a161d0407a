"""Series blocks, noise and injected pulses for the input stream."""

from dataclasses import dataclass, field

import numpy as np
from mfb_model import templates

INT16_MIN = -(1 << 15)
INT16_MAX = (1 << 15) - 1


def header_tuser(beam, trial, first=False, reserved=0):
    return 1 | (beam & 0x7) << 1 | (trial & 0x3FF) << 4 | int(first) << 14 | (reserved & 1) << 15


def data_tuser(noise_bits=0):
    # Bits 15:1 of a data beat are ignored, so they carry noise
    return (noise_bits << 1) & 0xFFFE


def pack_samples(samples):
    word = 0
    for lane, value in enumerate(samples):
        word |= (int(value) & 0xFFFF) << (16 * lane)
    return word


@dataclass
class Pulse:
    """A pulse injected into one series, with its arrival time in raw samples."""
    beam: int
    trial: int
    index: int
    arrival: float
    level: int
    width: int
    tau_state: int
    snr: float
    amplitude: float = 0.0
    tags: dict = field(default_factory=dict)


@dataclass
class Block:
    beam: int
    trial: int
    index: int
    samples: np.ndarray
    first: bool = False
    data_beats: int = None
    tlast: bool = True
    extra_beats: int = 0
    pulses: list = field(default_factory=list)

    def beats(self, rng):
        """Header and data beats, with random noise in the ignored TUSER bits."""
        out = [(self.index & ((1 << 64) - 1), header_tuser(self.beam, self.trial, self.first,
                                                            int(rng.integers(2))), 0)]
        full = len(self.samples) // 4
        count = full if self.data_beats is None else self.data_beats
        for beat in range(count + self.extra_beats):
            chunk = self.samples[4 * beat:4 * beat + 4] if beat < full else rng.integers(-999, 999, 4)
            last = int(self.tlast and beat == count + self.extra_beats - 1)
            out.append((pack_samples(chunk), data_tuser(int(rng.integers(1 << 15))), last))
        return out


def pulse_samples(length, pulse, taus, noise_sigma):
    """Raw samples of a pulse whose ideal matched S/N at its level is pulse.snr.

    The pulse is made over the blocks on either side as well, so that a block holding only part of it gets
    that part at the full pulse's scale.
    """
    values = templates.pulse(3 * length, pulse.arrival + length, pulse.snr, pulse.width, taus[pulse.tau_state],
                             pulse.level, noise_sigma)[length:2 * length]
    pulse.amplitude = float(np.max(np.abs(values)))
    return values


def noise_block(rng, length, sigma, offset=0.0):
    return rng.normal(offset, sigma, length)


def quantize(samples):
    return np.clip(np.rint(samples), INT16_MIN, INT16_MAX).astype(np.int64)


class Traffic:
    """Block sets of white noise over the active series, with pulses added where asked."""

    def __init__(self, build, seed, beams=None, trials=None, noise_sigma=24.0, start_index=1 << 20):
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.beams = build.beams if beams is None else beams
        self.trials = build.trials if trials is None else trials
        self.noise_sigma = noise_sigma
        self.start_index = start_index
        self.pulses = []
        self.first_sent = set()

    def period_index(self, period):
        return self.start_index + period * self.build.block

    def block_set(self, period, beam, pulses=(), trials=None, offset=0.0, first=None):
        """One beam's blocks of one period, each a Block, with the given pulses added."""
        index = self.period_index(period)
        blocks = []
        for trial in range(self.trials if trials is None else trials):
            samples = noise_block(self.rng, self.build.block, self.noise_sigma, offset)
            mine = [p for p in pulses if p.beam == beam and p.trial == trial and p.index == index]
            for pulse in mine:
                samples = samples + pulse_samples(self.build.block, pulse, self.build.taus, self.noise_sigma)
            is_first = (beam, trial) not in self.first_sent if first is None else first
            self.first_sent.add((beam, trial))
            blocks.append(Block(beam, trial, index, quantize(samples), first=is_first, pulses=mine))
            self.pulses += mine
        return blocks

    def periods(self, count, pulses_for=None, beam_order=None):
        """Block sets of several periods, beams in the given order, pulses from pulses_for(period, beam)."""
        blocks = []
        for period in range(count):
            for beam in (beam_order or range(self.beams)):
                pulses = pulses_for(period, beam) if pulses_for else ()
                blocks += self.block_set(period, beam, pulses)
        return blocks

    def random_pulses(self, period, beam, count, snr_range=(12.0, 50.0), levels=None, widths=(0, 1),
                      tau_states=None, margin=None):
        """Pulses at random series and times, kept apart so that each forms its own cluster."""
        build = self.build
        index = self.period_index(period)
        levels = list(range(build.levels)) if levels is None else levels
        tau_states = list(range(len(build.taus))) if tau_states is None else tau_states
        pulses = []
        used = []
        for _ in range(count * 20):
            if len(pulses) == count:
                break
            level = int(self.rng.choice(levels))
            scale = 1 << level
            edge = build.taps * scale if margin is None else margin
            if build.block - 2 * edge < 8:
                continue
            arrival = float(self.rng.uniform(edge, build.block - edge))
            trial = int(self.rng.integers(self.trials))
            if any(abs(trial - t) < 3 and abs(arrival - a) < 4 * build.taps * max(scale, s) for t, a, s in used):
                continue
            used.append((trial, arrival, scale))
            pulses.append(Pulse(beam, trial, index, arrival, level, int(self.rng.choice(widths)),
                                int(self.rng.choice(tau_states)), float(self.rng.uniform(*snr_range))))
        return pulses


def directed_pulses(traffic, period, beam):
    """One pulse swept over three adjacent trials, moving through levels, widths and tau states."""
    build = traffic.build
    if period == 0:
        return []
    level = (period + beam) % build.levels
    scale = 1 << level
    trial = (5 * period + 7 * beam) % (traffic.trials - 2) + 1
    arrival = build.taps * scale + ((37 * period + 11 * beam) % max(1, build.block - 2 * build.taps * scale))
    arrival += (period % 4) / 4.0
    width = period % 2
    tau_state = (period // 2) % len(build.taus)
    index = traffic.period_index(period)
    return [Pulse(beam, trial + step, index, arrival, level, width, tau_state, snr)
            for step, snr in ((-1, 14.0), (0, 30.0), (1, 16.0))]


def blocks_to_beats(blocks, rng):
    beats = []
    for block in blocks:
        beats += block.beats(rng)
    return beats
