Sorting networks, normalizer statistics and top-K
=================================================

Three sorting networks do all the ordering in Murray-MFB. They are Batcher's networks from the Sorting and selection
networks lecture slides, chapter 7, and each passes one compare-exchange level per clock. A set is a packed vector of
elements, element 0 in the low bits, and each element is a key above a small tag (``{key, tag}``). The tag moves with
its key, and equal keys are never swapped.

The odd-even merge sorter is a pipeline with a register after every level, so it takes a new set every clock and
needs no control beyond a valid bit. The two bitonic networks are folded. Each keeps its set in one register and runs
every level through the same K/2 comparators of ``mfb_bitonic_level``, with the level's span and directions decoded
from the valid pipeline. A folded network takes a new set on the clock the previous one leaves, and never earlier.

.. list-table::
   :header-rows: 1

   * - module
     - inputs
     - order
     - latency (clocks)
     - takes a set
     - used by
   * - ``mfb_oem_sort32``
     - 32
     - ascending, signed or unsigned keys
     - 15
     - every clock
     - ``mfb_norm`` (median and MAD)
   * - ``mfb_bitonic_sort``
     - K (4 or 16)
     - descending
     - 3 or 10
     - once the last set has left
     - ``mfb_topk`` (each group of new clusters)
   * - ``mfb_bitonic_merge``
     - 2 x K, both descending
     - descending, the larger K only
     - 3 or 5
     - once the last set has left
     - ``mfb_topk`` (group merged into the kept list)

The compare-exchange pairs are not tabulated. The generate loops evaluate the usual index formulas for each level, so
the odd-even merge network for 32 inputs has 191 comparators over 15 levels. The merger compares element i of one
list with element K-1-i of the other and keeps the larger, which leaves a bitonic sequence holding the top K, and then
runs log2(K) half-cleaner levels. In the folded networks a comparator pairs element ``i`` with element ``i + 2^s``
for the span ``2^s`` of the current level, so comparator ``p`` takes a different pair at each span and the element
outputs pick their partner by the same select.

Normalizer statistics
---------------------

``mfb_norm`` collects each level's 32 strided samples, with a flag per sample for each clip limit, while the level
streams. When the last strided sample of a level arrives, the clip decision is made from the two flag counts and the
clipped set enters the sorter at once, which frees the collection buffer for the next series. The sorted set gives
the median. Its lower half lies at or below the median and its upper half at or above it, so the distances for the
second pass are one subtraction each, with no absolute value. The second pass gives the MAD and sigma, then the
smoothed update, and one of the two dividers finds ``floor(2^24 / S')``.

Levels of one series finish at least two clocks apart, and a second pass is ready a fixed time after its first pass.
We therefore give a first pass the sorter input whenever it arrives and let a second pass wait one clock in a hold
register when they meet. The checker asserts that the hold register is never overwritten while full.

Note that the new statistics are never written into the registers that the scaling reads. Each bank has its loaded
values, which scale every sample of the series, and its next values, which only the writeback reads. A level that
finishes early (level 0 finishes about 30 raw samples before the block ends) therefore cannot change the scaling of
the rest of its own block. A short block writes back its loaded values, and a short seed block writes back
``B = 0``, ``S = F`` and ``floor(2^24 / F)``, whose divide is started at the first slot of every series. The bank
retires once its last slot has passed, every level has its reciprocal and the floor reciprocal is done.

Every level of a block completes within its last few dozen slots, so the reciprocals arrive together. A divider takes
26 clocks for one reciprocal at one quotient bit per clock. Two dividers take a request each, the first free one
first, because a single divider queues the six reciprocals of the large build behind each other (the bank then
retires 149 clocks after the last slot in the continuous-series case of the unit test, and 143 in the small build). The bank retires 76 clocks after the last slot in every case of the large
build's unit test and at most 91 in the small build's. The stall of a single active series at every block boundary
should shrink by the same amount, which was not measured at the top level. The delays were read from the simulator
runs of ``make test-unit_norm`` and ``make test-unit_norm_large`` in a copy of the testbench with a probe added that
logs the clocks from the last slot to the retire pulse. The probe is not part of the repository.

Top-K
-----

``mfb_topk`` writes each closed cluster into a record store of 2K entries and keeps only its S/N and store slot in
registers. The key through the networks is ``{valid, S/N with the sign bit inverted, rank}``, so the larger key is
the better cluster and padding (valid clear) sorts last. The rank is ``{1, K-1-i}`` for kept entry i and
``{0, K-1-j}`` for group entry j, which ranks equal S/N by closing order (see Top-K in the design notes). A full group
of K goes through the sorter and the merger (15 clocks in the large build) while the input is held, and the merge
result, without its rank, becomes the kept list. The store
slots that the new kept list does not name are free again. The list header template closes the set, the partial
group is padded and merged, and the header (with its count and discard fields filled) and the kept records leave in
order, one record every two clocks at most.

Timing
------

The large build's ``mfb_norm`` was synthesized alone at the slow corner with the regular threshold cells. It met the
2.604 ns clock at high synthesis effort, with a cell area of about 12,000 square microns. At medium effort the final
adders came out as ripple chains and the scaling products missed by up to 0.16 ns, which is why the scaling multiply
is split into three slices of the reciprocal. Both builds' ``mfb_norm`` and ``mfb_topk`` have been laid out by
``make pnr``, and the folded top-K networks are compared with the pipelined ones in the Top-K section of the
synthesis notes.

Proofs
------

The proofs in ``dv/formal`` run SymbiYosys (``make formal``, or ``make formal-sort`` for these five). Each harness
instantiates a network with 1-bit keys and 1-bit tags and proves, by k-induction over all input sequences, that
every output set is sorted and holds the same keys and tags as the set that entered. The harnesses of the folded
networks assume that a set enters only on a clock when no earlier set is short of its last level, which is the
contract that ``mfb_topk`` keeps and that the bound checkers assert in simulation. By the zero-one principle a
comparator network that sorts every 0-1 input sorts every input, and the wiring and the compare-exchange structure
do not depend on the key width, so 1-bit keys are enough. The comparison itself is checked at full width by the
unit tests. The tags are tied to their keys at the input, so a tag that parted from its key, or an element that was
duplicated or lost, changes one of the sums of keys, tags and key-tag products that the harness compares.

.. list-table::
   :header-rows: 1

   * - job
     - network
     - properties
     - result
   * - ``mfb_oem_sort32``
     - 32-input odd-even merge sorter
     - ascending, sums kept, valid after 15 clocks
     - proved by k-induction (depth 18), about 40 s
   * - ``mfb_bitonic_sort4``, ``mfb_bitonic_sort16``
     - folded bitonic sorters, sets spaced as above
     - descending, sums kept, valid after 3 or 10 clocks
     - proved by k-induction (depths 6 and 13), 2 s and 15 s
   * - ``mfb_bitonic_merge4``, ``mfb_bitonic_merge16``
     - folded bitonic mergers, both inputs assumed descending, sets spaced as above
     - descending, the result is a sub-multiset of the inputs, every input above its smallest key is kept
     - proved by k-induction (depths 6 and 8), 3 s and 27 s

The same properties are written as concurrent assertions in the bound checkers (``dv/sva/mfb_*_checker.sv``), which
share their functions with the harnesses through ``dv/sva/mfb_sort_props.svh`` and run in every simulation. In
simulation the keys are wide, so the sums there are a strong check rather than a proof of the multiset.

Unit tests
----------

``unit_sort`` runs every network at the widths the units use against Python's ``sorted()``, with random keys, heavy
ties, limit values, a set on every clock that a network takes one and a reset with sets in flight. ``unit_norm`` checks every scaled sample
against the scaling rule and every written-back B, S and R against a NumPy median and MAD of the strided samples,
with clipping, baseline steps, seed blocks, constant input held at the floor, short blocks and saturation.
``unit_topk`` checks whole lists against a stable sort by S/N in arrival order, with many equal S/N values and
identical records, every cluster of a set at one S/N, S/N rising through a set, sets from empty to several groups and
a stalled list receiver.
