"""Sizes of the controller's two builds."""

from dataclasses import dataclass


@dataclass(frozen=True)
class VrbBuild:
    name: str
    beams: int
    channels: int
    samples: int
    trigger_queue: int
    max_packets: int
    read_ahead: int

    @classmethod
    def small(cls):
        return cls("small", beams=2, channels=16, samples=16, trigger_queue=4, max_packets=8, read_ahead=4)

    @classmethod
    def large(cls):
        return cls("large", beams=8, channels=1024, samples=64, trigger_queue=16, max_packets=32, read_ahead=8)

    @classmethod
    def named(cls, name):
        return cls.large() if name == "large" else cls.small()

    @property
    def packet_bytes(self):
        return 4 * self.samples

    @property
    def data_beats(self):
        return self.packet_bytes // 16

    @property
    def sample_shift(self):
        return self.samples.bit_length() - 1
