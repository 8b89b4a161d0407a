"""Sizes of the two shipped builds."""

from dataclasses import dataclass


@dataclass(frozen=True)
class Build:
    name: str
    beams: int
    trials: int
    block: int
    levels: int
    templates: int
    taps: int
    taus: tuple  # tau of each tau state, in level samples
    K: int
    open: int = 64
    carry: int = 64
    log_words: int = 256  # words of recorded members per block set, one per entry and trial
    coin_beams: int = 1  # reset value of COIN_BEAMS

    @classmethod
    def small(cls):
        return cls("small", beams=2, trials=16, block=256, levels=4, templates=4, taps=16, taus=(0, 2), K=4)

    @classmethod
    def large(cls):
        return cls("large", beams=8, trials=1024, block=1024, levels=6, templates=8, taps=32, taus=(0, 1, 2, 4), K=16,
                   log_words=1024, coin_beams=3)

    @property
    def large_build(self):
        return self.name == "large"

    @property
    def tau_states(self):
        return len(self.taus)

    @property
    def slots(self):
        return sum(self.block >> level for level in range(self.levels))

    @property
    def series(self):
        return self.beams * self.trials

    @property
    def coin_keys(self):
        return 4 * self.beams * self.K

    @property
    def coin_records(self):
        return 2 * self.beams * (self.K + 1)

    @property
    def coin_lists(self):
        return 4 * self.beams

    def level_length(self, level):
        return self.block >> level

    def tau_log2(self, state):
        return self.taus[state].bit_length() - 1

    @property
    def interior_state(self):
        # The only tau state refined by the parabola has a nonzero tau on either side of it
        nonzero = [state for state, tau in enumerate(self.taus) if tau]
        return nonzero[1] if len(nonzero) >= 3 else None
