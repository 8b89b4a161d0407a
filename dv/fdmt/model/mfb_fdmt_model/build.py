"""Sizes of the front end's two builds."""

from dataclasses import dataclass


@dataclass(frozen=True)
class FdmtBuild:
    name: str
    beams: int
    channels: int
    trials: int
    block: int
    levels: int
    init_max: int = 4
    cache_beats: int = 40

    @classmethod
    def small(cls):
        return cls("small", beams=2, channels=64, trials=16, block=256, levels=3, cache_beats=40)

    @classmethod
    def large(cls):
        return cls("large", beams=8, channels=1024, trials=1024, block=1024, levels=4, cache_beats=144)

    @classmethod
    def named(cls, name):
        return cls.large() if name == "large" else cls.small()

    @property
    def large_build(self):
        return self.name == "large"

    @property
    def subbands(self):
        return self.channels >> self.levels

    @property
    def ring(self):
        return 4 * self.block

    @property
    def data_beats(self):
        return self.channels // 8

    @property
    def out_beats(self):
        return self.block // 4

    @property
    def f_min(self):
        """Lowest supported band top, in channel widths (bottom at half the top)."""
        return 2 * self.channels

    @property
    def f_max(self):
        """Highest supported band top, in channel widths (bottom at 0.99 of the top)."""
        return 100 * self.channels
