"""Tau estimators tried beside the tau holder, scored on the members that the model's clusters collect."""

import numpy as np

from mfb_model.datapath import vertex_value
from mfb_model.templates import level_sums, parabola_vertex, pulse

from tau_float import FIT_PHASES, best_over_arrivals, raw_tau


class MemberEstimators:
    """The raw-tau ladder with gains and the per-member response fit, from the specification's templates."""

    def __init__(self, build, shapes):
        self.build = build
        self.shapes = shapes
        self.window = 4 * build.block
        self.start = (build.taps + 2) << (build.levels - 1)
        self.hypotheses = [(width, state) for width in (0, 1) for state in range(build.tau_states)]
        self.gains = np.zeros((build.levels, build.templates))
        self.patterns = []
        for level in range(build.levels):
            patterns = []
            for width, state in self.hypotheses:
                for phase in np.arange(FIT_PHASES) / FIT_PHASES:
                    outputs = self._clean_outputs(level, width, state, phase)
                    template = 2 * state + width
                    self.gains[level, template] += self._vertex(outputs[template]) / FIT_PHASES
                    peak = int(np.argmax(outputs.max(axis=0)))
                    patterns.append(outputs[:, peak - 1:peak + 2].ravel())
            patterns = np.array(patterns)
            self.patterns.append(patterns / np.linalg.norm(patterns, axis=1, keepdims=True))

    def _clean_outputs(self, level, width, state, phase):
        """Float outputs of every template at the level for a noise-free pulse of unit S/N."""
        scale = 1 << level
        arrival = self.start + (scale - 1) / 2.0 + phase * scale
        clean = pulse(self.window, arrival, 1.0, width, self.build.taus[state], level, 1.0)
        normalized = level_sums(clean, level) / np.sqrt(scale)
        return np.array([np.convolve(normalized, shape)[:len(normalized)] for shape in self.shapes])

    @staticmethod
    def _vertex(row):
        peak = int(np.argmax(row))
        before, value, after = row[peak - 1], row[peak], row[peak + 1]
        offset = parabola_vertex(before, value, after)
        return value + 0.5 * offset * (after - before) + offset * offset * 0.5 * (before + after - 2.0 * value)

    def ladder_choice(self, members):
        """Raw tau of the highest rung, each rung the largest gain-corrected vertex value with that tau."""
        rungs = {}
        for level, window in members:
            for template, row in enumerate(window):
                value = vertex_value(int(row[0]), int(row[1]), int(row[2])) / self.gains[level, template]
                tau = raw_tau(self.build, level, template >> 1)
                rungs[tau] = max(rungs.get(tau, -np.inf), value)
        return max(rungs, key=rungs.get)

    def member_fit_choice(self, members):
        """Raw tau of the member and hypothesis whose three samples per template correlate best."""
        best, choice = -np.inf, None
        for level, window in members:
            observed = np.asarray(window, dtype=float).ravel()
            norm = np.linalg.norm(observed)
            if norm == 0:
                continue
            scores = self.patterns[level] @ observed / norm
            row = int(np.argmax(scores))
            if scores[row] > best:
                _, state = self.hypotheses[row // FIT_PHASES]
                best, choice = scores[row], raw_tau(self.build, level, state)
        return choice


def level_fit_choice(bank, item):
    """Raw tau from the level fit at the searched arrival that correlates best."""
    return best_over_arrivals(bank.build, item, lambda arrival: level_fit(bank, item["outputs"], arrival))


def peak_fit_choice(bank, item):
    """Raw tau from the peak fit at the searched arrival that correlates best."""
    return best_over_arrivals(bank.build, item, lambda arrival: peak_fit(bank, item["outputs"], arrival))


def level_fit(bank, outputs, arrival):
    """Score and raw tau of the seven-sample fit of each level on its own, keeping the level that correlates best."""
    build = bank.build
    observed = bank.model_features(outputs, arrival)
    size = build.templates * 7
    best, choice = -np.inf, None
    for level in range(build.levels):
        part = observed[level * size:(level + 1) * size]
        norm = np.linalg.norm(part)
        if norm == 0:
            continue
        rows = [number for number, (hypothesis_level, _, _) in enumerate(bank.hypotheses)
                if hypothesis_level == level]
        for number in rows:
            predicted = bank.predicted[number * FIT_PHASES:(number + 1) * FIT_PHASES, level * size:(level + 1) * size]
            scores = predicted @ part / (np.linalg.norm(predicted, axis=1) * norm)
            if scores.max() > best:
                _, _, state = bank.hypotheses[number]
                best, choice = scores.max(), raw_tau(build, level, state)
    return best, choice


def peak_fit(bank, outputs, arrival):
    """Score and raw tau of the fit of one sample per template and level, each at that template's expected peak."""
    observed = bank.model_features(outputs, arrival)[3::7]
    norm = np.linalg.norm(observed)
    if norm == 0:
        return -np.inf, None
    predicted = bank.predicted[:, 3::7]
    scores = predicted @ observed / (np.linalg.norm(predicted, axis=1) * norm)
    row = int(np.argmax(scores))
    level, _, state = bank.hypotheses[row // FIT_PHASES]
    return scores[row], raw_tau(bank.build, level, state)
