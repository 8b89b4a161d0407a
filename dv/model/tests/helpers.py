"""Stimulus shared by the model's self-checks."""

from mfb_model import ADDRESS, Build, MfbModel, load_bank, make_templates
from mfb_model.stream import block_beats
from mfb_model.templates import noise, pulse, to_samples


def started_model(build=None, trace=False, **settings):
    """A model with the templates in the active bank, the ring set up and the block enabled."""
    build = build or Build.small()
    model = MfbModel(build, trace=trace)
    load_bank(model, make_templates(build))
    assert model.write_reg(ADDRESS["CTRL"], 0x2) == "OKAY"
    for name, value in settings.items():
        assert model.write_reg(ADDRESS[name], value) == "OKAY", name
    assert model.write_reg(ADDRESS["RING_SIZE"], 4096) == "OKAY"
    assert model.write_reg(ADDRESS["CTRL"], 0x1) == "OKAY"
    return model


def push_block(model, beam, trial, index, samples, first=False):
    for beat in block_beats(beam, trial, index, samples, first):
        model.push_beat(*beat)


def noise_series(rng, build, blocks, sigma=30.0, mean=0.0):
    return noise(rng, build.block * blocks, sigma, mean)


def run_blocks(model, series, blocks, start_index=0, trials=None):
    """Send block sets in order: every beam, every trial, one block period at a time."""
    build = model.build
    beams = sorted({beam for beam, _ in series})
    for block in range(blocks):
        for beam in beams:
            for trial in trials or sorted(trial for key_beam, trial in series if key_beam == beam):
                samples = series[(beam, trial)][block * build.block:(block + 1) * build.block]
                push_block(model, beam, trial, start_index + block * build.block, samples)


def with_pulse(values, arrival, snr, width, tau_level, level, sigma=30.0):
    return values + pulse(len(values), arrival, snr, width, tau_level, level, sigma)


__all__ = ["started_model", "push_block", "noise_series", "run_blocks", "with_pulse", "to_samples"]
