"""Transaction-level model of the voltage ring-buffer controller."""

from .build import VrbBuild
from .model import (EXPIRED, KIND_DATA, KIND_HEADER, KIND_PACKET, KIND_TRAILER, MISSING, READ_ERROR, STATE_NAMES,
                    TAG_MAGIC, UNWRITTEN, VALID, VrbModel)
from .registers import ADDRESS, COUNTERS
from .trace import Trace
from .window import DumpPlan, Trigger, channel_window, make_word1, plan_dump, reference_sample

__all__ = [
    "VrbBuild", "VrbModel", "Trace", "Trigger", "DumpPlan", "plan_dump", "channel_window", "make_word1",
    "reference_sample", "ADDRESS", "COUNTERS", "VALID", "EXPIRED", "MISSING", "UNWRITTEN", "READ_ERROR",
    "STATE_NAMES", "KIND_DATA", "KIND_HEADER", "KIND_PACKET", "KIND_TRAILER", "TAG_MAGIC",
]
