"""Template bank, group delays, pulse injection and noise."""

from dataclasses import dataclass

import numpy as np
from scipy import stats

from .registers import coef_address, gd_address

FWHM = (1.0, 1.41)
FWHM_TO_SIGMA = 1.0 / (2.0 * np.sqrt(2.0 * np.log(2.0)))
COEF_SCALE = 1 << 11
COEF_MIN = -(1 << 11)
COEF_MAX = (1 << 11) - 1
ENERGY_TOLERANCE = 0.01


def template_shape(build, template):
    return template & 1, build.taus[template >> 1]


def pulse_cdf(time, width, tau):
    """Cumulative of a unit-area pulse arriving at 0, time in level samples."""
    sigma = FWHM[width] * FWHM_TO_SIGMA
    if tau == 0:
        return stats.norm.cdf(time, scale=sigma)
    return stats.exponnorm.cdf(time, tau / sigma, scale=sigma)


def binned_pulse(positions, arrival, width, tau):
    """Pulse integrated over unit bins centred on positions, all in level samples."""
    positions = np.asarray(positions, dtype=float)
    return pulse_cdf(positions + 0.5 - arrival, width, tau) - pulse_cdf(positions - 0.5 - arrival, width, tau)


def centre_tap(build, tau):
    # Scattered templates put the pulse near the end so the reversed tail fits
    return build.taps // 2 - 1 if tau == 0 else build.taps - 3


def float_template(build, template):
    width, tau = template_shape(build, template)
    taps = np.arange(build.taps)
    centre = centre_tap(build, tau)
    shape = binned_pulse(centre - taps, 0.0, width, tau)
    if tau == 0:
        shape[-1] = 0.0
    return shape / np.sqrt(np.sum(shape ** 2))


def quantize(shape):
    coefficients = np.clip(np.round(shape * COEF_SCALE), COEF_MIN, COEF_MAX).astype(np.int64)
    energy = np.sum(coefficients.astype(float) ** 2) / COEF_SCALE ** 2
    if abs(energy - 1.0) > ENERGY_TOLERANCE:
        raise ValueError(f"quantized template energy {energy:.4f} is not close to 1")
    return coefficients


def parabola_vertex(before, peak, after):
    denominator = before - 2.0 * peak + after
    return 0.0 if denominator == 0 else 0.5 * (before - after) / denominator


def float_response(build, shape, width, tau, lags):
    """Response of a filter to a pulse arriving at level time 0, at the given lags."""
    taps = np.arange(build.taps)
    return np.array([np.dot(shape, binned_pulse(lag - taps, 0.0, width, tau)) for lag in lags])


def group_delay(build, template, shape):
    """Lag of the response peak in sixteenths of a level sample, by a parabolic vertex.

    The probe is the unscattered Gaussian of the template's width, because the arrival time is the
    Gaussian centre and unscattered pulses often win on a scattered template.
    """
    width, _ = template_shape(build, template)
    lags = np.arange(-2, build.taps + 8)
    response = float_response(build, shape, width, 0, lags)
    peak = int(np.argmax(response))
    lag = lags[peak] + parabola_vertex(response[peak - 1], response[peak], response[peak + 1])
    return int(round(16 * lag))


@dataclass
class TemplateBank:
    shapes: np.ndarray          # float templates [templates, taps], unit energy
    coefficients: np.ndarray    # Q11 [templates, taps], signed
    gd: list                    # group delay per template, sixteenths of a level sample

    def register_writes(self):
        """(address, data) pairs that load this bank into the inactive coefficient bank."""
        writes = []
        for template, row in enumerate(self.coefficients):
            writes.append((gd_address(template), self.gd[template] & 0x1FF))
            for tap, value in enumerate(row):
                writes.append((coef_address(template, tap), int(value) & 0xFFF))
        return writes


def make_templates(build):
    shapes = np.array([float_template(build, template) for template in range(build.templates)])
    coefficients = np.array([quantize(shape) for shape in shapes])
    delays = [group_delay(build, template, shapes[template]) for template in range(build.templates)]
    return TemplateBank(shapes=shapes, coefficients=coefficients, gd=delays)


def load_bank(model, bank):
    """Write a template bank through the model's register interface, returning the responses."""
    return [model.write_reg(address, data) for address, data in bank.register_writes()]


# Pulses and noise

def raw_pulse(length, arrival, width, tau_level, level):
    """Unit-area pulse over raw samples 0..length-1, shaped at a level's resolution.

    arrival is the Gaussian centre in raw samples (fractions allowed), width is 0 or 1 and
    tau_level the scatter time in level samples.
    """
    scale = float(1 << level)
    edges = np.arange(length + 1) - 0.5
    cumulative = pulse_cdf((edges - arrival) / scale, width, tau_level)
    return np.diff(cumulative)


def level_sums(samples, level):
    return np.asarray(samples, dtype=float).reshape(-1, 1 << level).sum(axis=1)


def pulse(length, arrival, snr, width, tau_level, level, sigma):
    """Pulse whose ideal matched-filter S/N at the level is snr in white noise of sigma per raw sample."""
    shape = raw_pulse(length, arrival, width, tau_level, level)
    energy = np.sum(level_sums(shape, level) ** 2)
    return shape * snr * sigma * np.sqrt(float(1 << level)) / np.sqrt(energy)


def noise(rng, length, sigma, mean=0.0):
    return rng.normal(mean, sigma, length)


def to_samples(values):
    """Round to 16-bit signed raw samples."""
    return np.clip(np.round(values), -(1 << 15), (1 << 15) - 1).astype(np.int64)
