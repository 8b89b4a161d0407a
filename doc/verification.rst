Verification plan
=================

Murray-MFB is verified against one transaction-level reference model (``dv/model``), written from the interface
specification without reading the RTL. The model takes the same beats as the block and produces every list record,
trigger and counter. The top-level testbench (``dv/tb``) drives the block through cocotb and cocotbext-axi, lets the
model see the same stimulus, and compares the ring contents and the trigger stream bit for bit. The ring room and the
trigger FIFO depend on timing, so the model produces every list and trigger, and the comparison reconciles what is
missing with the drop counters. A test whose ring and FIFO never fill allows no drop at all. Where they can fill, each
dropped list must have met a ring that lacked room for it, with the room bounded from the head and the tail writes
that software saw, and each dropped trigger must have met sixteen earlier triggers not yet sent. The hardest units
(normalizer, filter bank, context manager, clustering) also have unit testbenches whose expected values come from
independent Python code in the test, written from the specification.

Every test runs from a random initial state with the bound SystemVerilog checkers compiled in, on fixed seeds, and
under a cycle watchdog that fails a test which stops making progress.

Test plan
---------

Tests are named ``<make test>.<cocotb test>``, and a name without a prefix belongs to the make test named before it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - case
     - test
     - cover point
   * - white-noise blocks with pulses over every series, several block periods, backpressure on every port
     - ``top_traffic.test_directed_pulses``, ``test_random_pulses_seed21``, ``test_random_pulses_seed22``
     - lists with 0 and K candidates, trigger FIFO non-empty with ready low
   * - reset alone, reset in mid-traffic, an access on every port in the first cycle after reset
     - ``top_regs.test_reset_alone``, ``test_reset_during_context_write``, ``test_reset_during_context_read``, ``test_reset_during_ring_write``, ``test_reset_during_trigger``, ``test_access_first_cycle_after_reset``
     - reset with a context read and a ring write outstanding
   * - register reset values and refused writes
     - ``top_regs.test_reset_values``, ``test_refused_writes``, ``test_strobes_interrupts_and_counter_clear``
     - SLVERR for each rule
   * - sample-index gap with a pulse rising at the old block's end
     - ``review_datapath.test_review_gap_after_rising_pulse``, ``top_traffic.test_sample_index_gap``
     - gap verdict with a pending peak
   * - short block on a negative baseline, long block, lost TLAST, out-of-range header
     - ``review_datapath.test_review_short_negative_baseline``, ``top_framing.*``
     - each framing counter moves
   * - flush in the middle of an out-of-range block's data beats
     - ``top_framing.test_flush_during_range_discard``
     - discarded beats after the flush, no ``CNT_LONG``
   * - context writeback answered SLVERR or DECERR, with the whole, none or half of the record landing
     - ``top_context.test_write_errors``, ``test_write_error_single_series``
     - error response releasing the read-after-write wait
   * - ring record writes answered SLVERR (data kept) and DECERR (data lost)
     - ``top_corner.test_ring_write_errors``
     - list counted as written with a failed record
   * - missing trial inside a block set with a carried cluster
     - ``review_cluster.test_review_missing_trial_with_carry``, ``top_framing.test_missing_trial``
     - forward trial jump
   * - single active series over several blocks
     - ``top_traffic.test_single_series``
     - fetch held by the read-after-write check
   * - bank swap under traffic with a peak on a block's last sample
     - ``review_datapath.test_review_swap_last_sample_peak``, ``top_corner.test_bank_swap_under_traffic``
     - swap pending while a list on the old bank is in flight
   * - full ring while the trigger stream is stalled, then recovery
     - ``top_corner.test_full_ring_trigger_stall``
     - list dropped, trigger dropped, each only while the ring or FIFO lacked room
   * - pulse straddling a block boundary at the deepest level
     - ``review_cluster.test_review_straddle_deepest_level``, ``top_corner.test_straddle_deepest_level``
     - carried entry closing in the next set
   * - carried drift with one or two unrelated pulses inside its old box, far from its members
     - ``review_cluster.test_review_box_absorbs_unrelated_pulse``, ``test_review_box_keeps_close_clusters_apart``
     - carried entry linking only near its recorded members
   * - candidate storm with many merges
     - ``top_corner.test_candidate_storm``
     - FIFO credit stalls the scheduler, merge of three or more entries
   * - baseline step at every level
     - ``review_datapath.test_review_baseline_step``
     - clip fallback
   * - disable with a carried cluster
     - ``review_cluster.test_review_disable_with_carry``
     - flush list
   * - large build with a few active series, 8 consecutive series at 100-cycle latency
     - ``top_large.test_large_short_traffic``, ``test_large_throughput``
     - clocks between header beats eight series apart, printed beside the target and the slot floor
   * - every active beam closing its set back to back with a full list, a trigger on every record
     - ``top_measure.test_trigger_latency_worst``
     - trigger FIFO full while lists of other beams are still coming

Measurements
------------

``top_measure`` measures the requirements' targets on the large build and prints a table of every target with its
misses. In CI it runs short: about 40 injected pulses for the time and S/N targets, about 40 scattered pulses for the
tau target, and three periods of back-to-back block sets for the trigger latency. ``make measure`` runs the same test
outside CI on the simulator alone, with at least ``MEASURE_PULSES`` (240) pulses per target and ``MEASURE_PERIODS``
(8) periods of back-to-back sets, and prints the table from the log. A scattered pulse counts as right when the
cluster's tau holder chose the injected tau in raw samples (its level plus the log2 of its state's tau), whatever
level the best member is on.

The tau target is measured on the large build. The small build has a single scattered state, so none of its estimates
is bounded on both sides by the grid, and the tau holder cannot correct a finer level's estimate there.
``model.test_tau_study`` measures the tau choice of both builds in the reference model alone, over pulses at every
level, width, tau state and sub-sample phase, and the small build's figure is listed among the known issues.

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily. Each property is written as an immediate
assertion for the proof and again as concurrent SVA in a bound checker for simulation. ``make ci`` runs every job, each
with a five-minute limit, and an undecided proof fails.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - job
     - property
     - kind
   * - ``mfb_oem_sort32``
     - the 32-input odd-even merge sorter sorts every 0-1 input (with the zero-one principle, every input)
     - k-induction, unbounded
   * - ``mfb_bitonic_sort4``, ``mfb_bitonic_sort16``
     - the bitonic sorters sort every 0-1 input
     - k-induction, unbounded
   * - ``mfb_bitonic_merge4``, ``mfb_bitonic_merge16``
     - the bitonic mergers keep the top half of every pair of sorted 0-1 inputs, in order
     - k-induction, unbounded
   * - ``mfb_ctx_raw``
     - no record is fetched for a series with a write pending or unanswered (four-beat records)
     - bounded, depth 30, which covers a whole fetch, run and writeback
   * - ``mfb_dec_credit``
     - the clustering FIFO never overflows, whatever the latency and drain rate
     - PDR, unbounded
   * - ``mfb_ingest_fifo``
     - the sample and header FIFOs never overflow or underflow
     - PDR, unbounded
   * - ``mfb_peak_div``
     - the restoring divider's quotient is exact (8-bit divider)
     - unbounded
   * - ``mfb_out_ring``
     - the ring fill never exceeds the ring size (sizes 2 to 8, the tail moving forward by at most the fill)
     - k-induction, unbounded

The context ordering was also model-checked in Murphi before its RTL was written (``ctx_model.rst``, ``make model``,
outside CI).

Mutants
-------

Thirty one-line faults were drawn once across the units, half in control logic (``dv/mutants/table.tsv``). Each is
applied to a copy of the RTL and run against the test named in its row. Two survivors are waived as equivalent, with
their reasons in ``dv/mutants/waived.txt``. ``make mutants`` runs the units listed in ``dv/mutants/enabled.txt``.
