"""Template bank properties."""

import numpy as np
import pytest

from mfb_model import Build, make_templates
from mfb_model.datapath import effective_coefficients
from mfb_model.reference import normalize, outputs, peak
from mfb_model.templates import binned_pulse, float_response, pulse, template_shape

BUILDS = [Build.small(), Build.large()]


@pytest.mark.parametrize("build", BUILDS)
def test_unit_energy_and_range(build):
    bank = make_templates(build)
    assert bank.coefficients.shape == (build.templates, build.taps)
    assert np.allclose((bank.shapes ** 2).sum(axis=1), 1.0)
    energy = (bank.coefficients.astype(float) ** 2).sum(axis=1) / 2 ** 22
    assert np.all(np.abs(energy - 1.0) < 0.01)
    assert bank.coefficients.min() >= -2048 and bank.coefficients.max() <= 2047
    assert all(0 <= gd < 512 for gd in bank.gd)


@pytest.mark.parametrize("build", BUILDS)
def test_unscattered_templates_survive_folding(build):
    bank = make_templates(build)
    raw = bank.coefficients & 0xFFF
    folded = effective_coefficients(raw, build)
    for template in (0, 1):
        assert bank.coefficients[template][-1] == 0
        assert list(folded[template]) == list(bank.coefficients[template])


@pytest.mark.parametrize("build", BUILDS)
def test_template_index_mapping(build):
    bank = make_templates(build)
    for template in range(build.templates):
        width, tau = template_shape(build, template)
        assert width == template & 1 and tau == build.taus[template >> 1]
        row = bank.shapes[template]
        if tau:
            # The reversed tail decays towards tap 0
            centre = int(np.argmax(row))
            assert np.all(np.diff(row[:centre + 1]) > 0)


@pytest.mark.parametrize("build", BUILDS)
def test_group_delay_is_the_response_peak(build):
    bank = make_templates(build)
    for template in range(build.templates):
        width, _ = template_shape(build, template)
        lags = np.linspace(0, build.taps, 16 * build.taps + 1)
        response = float_response(build, bank.shapes[template], width, 0, lags)
        assert abs(lags[np.argmax(response)] - bank.gd[template] / 16) <= 1 / 8


def test_injected_pulse_has_the_requested_snr():
    build = Build.small()
    bank = make_templates(build)
    for level in range(build.levels):
        values = pulse(2048, 1000.0 + (1 << level) / 2 - 0.5, 25.0, 0, 0, level, 3.0)
        normalized = normalize(values, level, 0.0, 3.0)
        snr, _, template = peak(outputs(normalized, bank.shapes))
        assert template in (0, 1)
        assert abs(snr - 25.0) < 0.5
    assert np.isclose(binned_pulse(np.arange(-20, 21), 0.3, 1, 2).sum(), 1.0, atol=1e-4)
