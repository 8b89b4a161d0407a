"""Bit-exact transaction-level model of the matched-filter bank.

Build.small() and Build.large() give the sizes. MfbModel(build) takes register accesses
(write_reg(addr, data, strb) returns 'OKAY' or 'SLVERR', read_reg(addr) returns (data, resp)) and
input beats (push_beat(tdata, tuser, tlast)). Its outputs are lists (each a list of 256-bit
records, header first), written (whether each list went to the ring), triggers ((beat0, beat1)
pairs), trigger_lists (the number of the list each trigger came from) and counters (by register
name). A header that ends a block short is held until its own block starts, which is at the next
beat, at the enable if it came while disabled, or when start_held() is called. flush() does what
the block does after it is disabled and drained, invalidate_context(series) makes a series' record absent, context_write_error(series,
memory) answers its last writeback with an error, ring_write_error(records) counts error responses
on ring records, and reset() is a block reset.
The ring fill, the trigger FIFO and bus errors depend on timing, so the model sends every trigger
and decides ring room from its own head and tail (exact while software moves the tail only between
bursts of traffic). The registers affected are listed in TIMING_DEPENDENT.

In the flag and drop modes of COIN_CTRL the coincidence stage (coincidence.py) takes every list as
top-K hands it on (list_arrives(records) is that entry point). A list's triggers leave at the end of
its compare pass, and vetoed ones go to vetoed instead. The list joins lists, written and the
counters only when it is judged, which is in arrival order, so a list's number is its arrival
number in every mode. judged_by gives, for each list, the arrival number of the list whose pass
let it be judged (None at the drain). None of this depends on timing: judgement follows the
arrival order and the record store's count of waiting lists, and the drain point is flush(). When
a judged list leaves the record store only holds top-K back, which the ports do not show. model.closed holds every
closed cluster, discarded ones included. MfbModel(build, trace=True) keeps each block's loaded
statistics, normalized samples, filter outputs and peaks (before clustering) in model.trace.

templates.make_templates(build) gives the float and Q11 templates and their group delays.
templates.pulse() and templates.noise() make test input, stream.block_beats() packs it, and
reference has the float filter for the S/N and timing targets.
"""

from .build import Build
from .model import MfbModel, SEED, GAP, CONTINUOUS
from .records import decode_candidate, decode_header, record_words
from .registers import ADDRESS, COUNTERS, TIMING_DEPENDENT
from .templates import TemplateBank, make_templates, load_bank

__all__ = [
    "Build", "MfbModel", "SEED", "GAP", "CONTINUOUS", "decode_candidate", "decode_header", "record_words",
    "ADDRESS", "COUNTERS", "TIMING_DEPENDENT", "TemplateBank", "make_templates", "load_bank",
]
