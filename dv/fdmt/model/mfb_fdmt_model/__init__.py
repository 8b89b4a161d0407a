"""Transaction-level model of the FDMT front end."""

from .build import FdmtBuild
from .fdmt import dedisperse_block, stage1, stage2
from .model import CUT_DISABLE, CUT_OVERTAKE, CUT_READ_ERROR, CUT_RESTART, ROWS_CAP, BlockSet, FdmtModel
from .paths import operand_misses, path_terms, row_terms, trial_path
from .plan import Plan, capacities, delay, make_plan, q16, scaled
from .registers import ADDRESS, COUNTERS, MASK_WINDOW, OKAY, PLAN_ROWS, SLVERR, active_word
from .stream import OutputHeader, block_beats, spectrum_beats, unpack_samples

__all__ = [
    "FdmtBuild", "Plan", "make_plan", "capacities", "delay", "q16", "scaled", "stage1", "stage2",
    "dedisperse_block", "operand_misses", "row_terms", "trial_path", "path_terms", "FdmtModel", "BlockSet",
    "ROWS_CAP", "CUT_DISABLE", "CUT_OVERTAKE", "CUT_READ_ERROR", "CUT_RESTART", "ADDRESS", "COUNTERS", "MASK_WINDOW", "PLAN_ROWS",
    "OKAY", "SLVERR", "active_word", "OutputHeader", "block_beats", "spectrum_beats", "unpack_samples",
]
