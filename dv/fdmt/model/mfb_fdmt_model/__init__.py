"""Transaction-level model of the FDMT front end."""

from .build import FdmtBuild
from .fdmt import dedisperse_block, stage1, stage2
from .paths import operand_misses, path_terms, row_terms, trial_path
from .plan import Plan, capacities, delay, make_plan, q16, scaled

__all__ = [
    "FdmtBuild", "Plan", "make_plan", "capacities", "delay", "q16", "scaled", "stage1", "stage2",
    "dedisperse_block", "operand_misses", "row_terms", "trial_path", "path_terms",
]
