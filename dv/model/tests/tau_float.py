"""Float choices of tau: the ideal matched filter at raw resolution and a fit to the bank's outputs."""

import itertools

import numpy as np

from mfb_model.templates import FWHM, FWHM_TO_SIGMA, level_sums, pulse, pulse_cdf

BANDS = ((15.0, 20.0), (20.0, 30.0), (30.0, 50.0), (50.0, 128.0), (128.0, 250.0))
PHASES = (0.0, 0.25, 0.5, 0.75)
RAW_PHASES = (0.0, 0.25, 0.5, 0.75)
FIT_PHASES = 8


def band_name(band):
    low, high = band
    return f"{low:g}-{high:g}" if high < 250 else f"{low:g} up"


def raw_tau(build, level, state):
    return build.taus[state] << level


def stratified(build, rng, band, rounds):
    """Every level, width, tau state (none included) and phase, rounds times over, at S/N drawn in the band."""
    combos = list(itertools.product(range(build.levels), (0, 1), range(build.tau_states), PHASES)) * rounds
    rng.shuffle(combos)
    return [dict(level=level, width=width, state=state, phase=phase, snr=float(rng.uniform(*band)))
            for level, width, state, phase in combos]


class FloatBank:
    """The bank's float templates on every level, and the grid hypotheses of the ideal filter."""

    def __init__(self, build, shapes, gd):
        self.build = build
        self.shapes = shapes
        self.gd = np.asarray(gd, dtype=float) / 16.0
        self.window = 4 * build.block
        self.start = (build.taps + 2) << (build.levels - 1)
        self.hypotheses = [(level, width, state) for level in range(build.levels) for width in (0, 1)
                           for state in range(build.tau_states)]
        self._ideal_spectra = self._ideal_templates()
        self.predicted = self._predicted_features()

    # Ideal filter: every hypothesis at raw resolution and every raw phase

    def _raw_shape(self, level, width, state, phase):
        scale = float(1 << level)
        sigma = FWHM[width] * FWHM_TO_SIGMA * scale
        tau = float(raw_tau(self.build, level, state))
        extent = int(np.ceil(5 * sigma + 9 * tau)) + 2
        positions = np.arange(-extent, extent + 1)
        shape = (pulse_cdf((positions + 0.5 - phase) / scale, width, tau / scale)
                 - pulse_cdf((positions - 0.5 - phase) / scale, width, tau / scale))
        return shape / np.sqrt(np.sum(shape ** 2)), extent

    def _ideal_templates(self):
        spectra, offsets = [], []
        for level, width, state in self.hypotheses:
            for phase in RAW_PHASES:
                shape, extent = self._raw_shape(level, width, state, phase)
                padded = np.zeros(self.window)
                padded[:len(shape)] = shape
                spectra.append(np.conj(np.fft.rfft(padded)))
                offsets.append(extent + phase)
        return np.array(spectra), np.array(offsets)

    def ideal_choice(self, data, arrival, level):
        """Raw tau of the hypothesis with the largest matched output whose arrival is within a level sample."""
        spectra, offsets = self._ideal_spectra
        correlation = np.fft.irfft(np.fft.rfft(data)[None, :] * spectra, n=self.window)
        reach = float(1 << level)
        best, choice = -np.inf, None
        for row, offset in enumerate(offsets):
            low = int(np.ceil(arrival - reach - offset))
            high = int(np.floor(arrival + reach - offset))
            # The correlation is circular, so a negative lag wraps to the end
            value = np.take(correlation[row], np.arange(low, high + 1), mode="wrap").max()
            if value > best:
                best, choice = value, row // len(RAW_PHASES)
        level, _, state = self.hypotheses[choice]
        return raw_tau(self.build, level, state)

    # The bank's outputs near the pulse, and the responses each hypothesis predicts

    def features(self, data, arrival):
        """Seven outputs of every template on every level around its expected response peak."""
        build = self.build
        values = []
        for level in range(build.levels):
            scale = 1 << level
            normalized = level_sums(data, level) / np.sqrt(scale)
            centre = (arrival - (scale - 1) / 2.0) / scale
            for template, shape in enumerate(self.shapes):
                low = int(np.floor(centre + self.gd[template])) - 3
                segment = normalized[low - build.taps:low + 7]
                values.append(np.convolve(segment, shape)[:len(segment)][-7:])
        return np.concatenate(values)

    def model_features(self, outputs, arrival):
        """The same outputs taken from the model's fixed-point filter, outputs[level] over the whole run."""
        build = self.build
        values = []
        for level in range(build.levels):
            scale = 1 << level
            centre = (arrival - (scale - 1) / 2.0) / scale
            for template in range(build.templates):
                low = int(np.floor(centre + self.gd[template])) - 3
                values.append(outputs[level][template, low:low + 7] / 256.0)
        return np.concatenate(values)

    def _predicted_features(self):
        build = self.build
        predicted = []
        for level, width, state in self.hypotheses:
            scale = 1 << level
            for phase in np.arange(FIT_PHASES) / FIT_PHASES:
                arrival = self.start + (scale - 1) / 2.0 + phase * scale
                clean = pulse(self.window, arrival, 1.0, width, build.taus[state], level, 1.0)
                predicted.append(self.features(clean, arrival))
        predicted = np.array(predicted)
        return predicted / np.linalg.norm(predicted, axis=1, keepdims=True)

    def fit_choice(self, observed):
        """Best normalized correlation and the raw tau of the hypothesis whose predicted outputs fit best."""
        norm = np.linalg.norm(observed)
        if norm == 0:
            return -np.inf, None
        score = self.predicted @ observed / norm
        row = int(np.argmax(score))
        level, _, state = self.hypotheses[row // FIT_PHASES]
        return score[row], raw_tau(self.build, level, state)

    def sample(self, item, rng):
        """Noisy raw data of unit sigma with the pulse, and its arrival in raw samples."""
        scale = 1 << item["level"]
        arrival = self.start + (scale - 1) / 2.0 + item["phase"] * scale
        clean = pulse(self.window, arrival, item["snr"], item["width"], self.build.taus[item["state"]],
                      item["level"], 1.0)
        return clean + rng.normal(0.0, 1.0, self.window), arrival


def ideal_study(build, bank, pulses, rng):
    """Whether the ideal filter chooses the injected tau, per pulse, on float input of its own."""
    results = []
    for item in pulses:
        data, arrival = bank.sample(item, rng)
        results.append(bank.ideal_choice(data, arrival, item["level"]) == raw_tau(build, item["level"], item["state"]))
    return results


def searched(build, item):
    """Arrivals within one level sample of the truth in eighths, the search the ideal filter makes too."""
    scale = 1 << item["level"]
    return item["arrival"] + np.arange(-FIT_PHASES, FIT_PHASES + 1) * scale / FIT_PHASES


def best_over_arrivals(build, item, choice):
    """Raw tau of the arrival whose fit scores best, choice giving (score, tau) for an arrival."""
    return max((choice(arrival) for arrival in searched(build, item)), key=lambda result: result[0])[1]


def model_fit(build, bank, pulses):
    """Whether the fit to the model's own filter outputs chooses the injected tau, per traced pulse."""
    return [best_over_arrivals(build, item, lambda arrival: bank.fit_choice(bank.model_features(item["outputs"],
                                                                                                  arrival)))
            == raw_tau(build, item["level"], item["state"]) for item in pulses]
