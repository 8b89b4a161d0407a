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
under a cycle watchdog that fails a test which stops making progress. A reset synchronizer that the random start leaves
low would not fall with the first reset in simulation, so the bank's bench sets its two flops high before that reset
falls. The reset then clears every flop of the bank before the first clock edge on any seed, as it does in silicon.

In the flag and drop modes of the coincidence stage the model judges every list from the sequence of lists alone
(its rule, the record store's count of waiting lists, and the drain, which the model takes at its flush), so the
masks, flags, header counts and coincidence counters are exact. Lists reach the ring in arrival order as before, and
the model adds a list to its output only when it is judged. A dropped list's room is then bounded from the close of
the set whose pass let it be judged, while a dropped trigger is still timed from its own set's close, because it
leaves at the end of its own list's pass. When a judged list leaves the record store only holds top-K back, which
no port shows. The stage's own rules are checked on lists worked out by hand in ``model.test_coin``.

Port order
----------

By default the testbench hands every input beat to the model when the beat is queued, which is right as long as no
register write that changes the datapath meets the stream. The swap and enable tests need more, so their bench
(``port_order=True``) gives the model each beat in the clock in which the port accepts it. A register write reaches
the model in the clock in which its response is first offered, after the beats accepted before that clock and ahead
of those accepted in it or later, which is the specification's rule for the bank of a set opened near a swap.

A monitor of the ring port (``dv/tb/mfb_port_order.py``) notes the clock of every list's last write response, and
the model counts a list as written from the next clock on, which ends a pending swap as the specification says. The
specification does not say how many clocks after that response the block clears the pending bit, so the testbench
takes the block's answer for a bank write accepted within 8 clocks of it (``SWAP_SETTLE_CLOCKS``) and checks every
other bank write against the model. In both pending tests of ``make test-top_swap`` the first bank write that the
block accepted was accepted 5 clocks after the response. Where the old list is dropped, the ring port shows nothing,
so ``top_swap.test_swap_settles_when_the_old_list_is_dropped`` times the drop by the ``irq`` of
``IRQ_STATUS.list_drop``. It does not judge writes accepted in the 2 clocks before that ``irq``, and it gives the
same 8 clocks after it. The first write accepted there came 8 clocks after the ``irq``, at the edge of that
allowance. Lists that the block drops for a full ring are seen only when a later
list is written, so a test that drops lists and writes a bank under a pending swap would need more than this
monitor, and none does.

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
     - ``top_traffic.test_directed_pulses``, ``top_random.test_random_pulses_seed21``, ``test_random_pulses_seed22``
     - lists with 0 and K candidates, trigger FIFO non-empty with ready low
   * - reset alone, reset in mid-traffic, an access on every port in the first cycle after reset
     - ``top_reset.test_reset_alone``, ``test_reset_during_context_write``, ``test_reset_during_context_read``, ``test_reset_during_ring_write``, ``test_reset_during_trigger``, ``test_reset_with_context_read_and_ring_write``, ``test_access_first_cycle_after_reset``
     - reset with a context read and a ring write outstanding
   * - register reset values and refused writes
     - ``top_regs.test_reset_values``, ``test_refused_writes``, ``test_strobes_interrupts_and_counter_clear``
     - SLVERR for each rule
   * - sample-index gap with a pulse rising at the old block's end
     - ``review_datapath.test_review_gap_after_rising_pulse``, ``top_traffic.test_sample_index_gap``
     - gap verdict with a pending peak
   * - short block on a negative baseline, long block, lost TLAST, out-of-range header
     - ``review_datapath.test_review_short_negative_baseline``, ``top_framing.*``, ``top_order.test_out_of_range_header``
     - each framing counter moves
   * - flush in the middle of an out-of-range block's data beats
     - ``top_framing.test_flush_during_range_discard``
     - discarded beats after the flush, no ``CNT_LONG``
   * - enable cleared while the stream offers the data beats of an out-of-range block, or beats past a block's end
     - ``top_framing.test_disable_during_range_discard``, ``test_disable_during_long_discard``
     - none yet (each test asserts that ``tready`` stayed low with a beat offered on every disabled clock, and that
       the cut fell inside the discard)
   * - enable cleared while the open block set holds a cluster swept closed at an end event, fresh or carried, with
       coincidence off and in the flag mode
     - ``top_drain.*``
     - none yet (each test fails when ``STATUS.idle`` has not risen 30,000 clocks after the disable)
   * - every unit idle long before the disable, with two beams in the flag mode and the open set holding a carried
       cluster that another beam's flush list coincides with
     - ``top_drain.test_flush_lists_after_the_coincidence_drain``, ``unit_regs.flush_follows_the_coin_drain``,
       ``unit_topk.test_open_set_is_idle``
     - none yet (the control checker asserts that the flush follows the coincidence drain, and the drain checker
       that top-K holds no cluster when idle rises)
   * - a seed block cut short by ``tlast`` or by the next header (a series' first block, a restart by the
       first-block flag, two in a row, or one whose writeback is answered SLVERR), then whole blocks
     - ``top_reseed.*``
     - none yet (the tests compare every context writeback with the model and expect no candidate from white
       noise, and only the injected pulse where there is one)
   * - short seed blocks of several series on two beams of three trials, each sent in one frame with whole blocks
       of other series, one of them cut by the other beam's header and one with no data beat, and a beam's trial 1
       seeding short (first sent, or restarted by the first-block flag) while its trials 0 and 2 run
     - ``top_reseed_beams.test_interleaved_short_seeds``, ``test_interleaved_short_seeds_with_empty_block``,
       ``test_second_series_seeds_short_by_tlast``, ``test_second_series_seeds_short_by_header``
     - none yet (each test also checks the model's verdict and the block's reseed bit for every block against the
       ones the specification gives)
   * - the writeback of a short seed block on beam 1 answered DECERR, with the whole, none or half of the record
       landing, and a read error (SLVERR, or DECERR with the next block short again) on the fetch after it
     - ``top_reseed_beams.test_decerr_on_first_block_leaves_no_record``, ``test_decerr_keeps_the_old_record``,
       ``test_decerr_keeps_the_new_record``, ``test_decerr_tears_the_record``,
       ``test_slverr_on_fetch_after_short_seed``, ``test_decerr_on_fetch_after_short_seed_then_short_again``
     - none yet (as above, and the sequence numbers follow the record that the memory kept or the absent one)
   * - short blocks that are not seeds (one at a gap of a running beam, one on a continuous series), and a short
       block at a gap whose header has the first-block flag
     - ``top_reseed_beams.test_short_blocks_not_seeds_by_tlast``, ``test_short_blocks_not_seeds_by_header``,
       ``test_short_seed_by_first_flag_at_a_gap``
     - none yet (as above)
   * - large build, two beams of two trials over four periods, with a short seed block cut by the other beam's
       header and a short restart by the first-block flag
     - ``top_reseed_large.test_large_short_seeds_on_two_beams``
     - none yet (as above)
   * - context writeback answered SLVERR or DECERR, with the whole, none or half of the record landing
     - ``top_context.test_write_errors``, ``test_write_error_single_series``
     - error response releasing the read-after-write wait
   * - context writeback answered with an error that keeps the new beats 0 and 63 and an old beat between them
     - ``top_context.test_write_error_mixed_record``
     - none yet (the test asserts that the kept record mixes old and new beats and fails its check word)
   * - one bit flipped in a stored record between two blocks of its series (filter history, peak look-back, an
       unused beat, the check word)
     - ``top_context.test_flipped_record_bit``
     - none yet
   * - the check word, framing, sequence and unused bits of every record written
     - every top-level test, and ``top_context.test_record_check_word`` for the sequence count
     - none yet (the test asserts that every writeback was checked)
   * - ring record writes answered SLVERR (data kept) and DECERR (data lost)
     - ``top_corner.test_ring_write_errors``
     - list counted as written with a failed record
   * - missing trial inside a block set with a carried cluster
     - ``review_cluster.test_review_missing_trial_with_carry``, ``top_order.test_missing_trial``
     - forward trial jump
   * - single active series over several blocks
     - ``top_traffic.test_single_series``, ``top_large.test_large_single_series_throughput``
     - fetch held by the read-after-write check
   * - context record with one flipped bit, a wrong check word, or a middle beat left from an older writeback
     - ``unit_ctx.test_check_word``, ``test_stale_beat``, ``test_written_check_word``
     - record whose check word differs from the CRC of its beats
   * - bank swap under traffic with a peak on a block's last sample, and a swap requested inside an open block set
     - ``review_datapath.test_review_swap_last_sample_peak``, ``top_corner.test_bank_swap_under_traffic``, ``test_bank_writes_while_swap_pending``
     - swap pending while a list on the old bank is in flight, SLVERR for a bank write while a swap is pending
   * - five bank swaps with the source never pausing, each answered within three clocks of the first header of a
       block set (on seed 701 the header came 3 and 2 clocks before, in the same clock, and 1 and 2 clocks after),
       with other thresholds, coefficients and group delays loaded into the old bank between swaps
     - ``top_swap.test_swaps_with_the_stream_flowing``
     - none (the test asserts that a set's first header came within two clocks of a swap response)
   * - bank writes and ``STATUS`` reads back to back from a swap inside an open set until 300 clocks after its list
       is written, with the trigger stream running or stalled
     - ``top_swap.test_swap_pending_until_the_list_is_written``, ``test_swap_settles_with_the_trigger_stream_stalled``
     - SLVERR for a bank write while a swap is pending
   * - the same with the ring left full, so that the old set's list is dropped, timed by the ``irq`` of
       ``IRQ_STATUS.list_drop``
     - ``top_swap.test_swap_settles_when_the_old_list_is_dropped``
     - list dropped
   * - enable set again while the block drains, then after idle
     - ``top_swap.test_enable_refused_while_draining``
     - flush list
   * - a swap answered after the header that ends a block short and before that header's block starts (on seed
       731 the header went in 7 clocks before the swap response and its first data beat 323 clocks after)
     - ``top_swap.test_swap_while_a_short_header_waits``
     - none (the test asserts the order of the header, the swap response and the first data beat)
   * - a header that ends a block short after enable is cleared, held through idle, an idle swap and the enable
     - ``top_swap.test_swap_while_a_header_is_held_disabled``
     - none (the test asserts that the header and nothing after it went in while disabled)
   * - full ring while the trigger stream is stalled, then recovery
     - ``top_corner.test_full_ring_trigger_stall``
     - list dropped, trigger dropped, each only while the ring or FIFO lacked room
   * - pulse straddling a block boundary at the deepest level
     - ``review_cluster.test_review_straddle_deepest_level``, ``top_corner.test_straddle_deepest_level``
     - carried entry closing in the next set
   * - carried drift with one or two unrelated pulses inside its old box, far from its members
     - ``review_cluster.test_review_box_absorbs_unrelated_pulse``, ``test_review_box_keeps_close_clusters_apart``
     - carried entry linking only near its recorded members
   * - clusters of equal S/N in one list, closing in an order that the member key would reverse, more than K of them
     - ``top_corner.test_equal_snr_closing_order``, ``unit_topk.test_tie_breaks``, ``test_one_snr``
     - none yet (the test asserts that the model's list has one S/N, a discard and the first K clusters to close)
   * - candidate storm with many merges
     - ``top_corner.test_candidate_storm``
     - FIFO credit stalls the scheduler, merge of three or more entries
   * - candidate storm near the worst-case rate, with merges and with a full table, backpressure on the ring and the
       trigger stream
     - ``top_storm.test_dense_storm_merges``, ``test_dense_storm_full_table``
     - none yet (each test prints its rate and asserts at least 90% of the bound of 240 candidates a series-block)
   * - baseline step at every level
     - ``review_datapath.test_review_baseline_step``
     - clip fallback
   * - disable with a carried cluster
     - ``review_cluster.test_review_disable_with_carry``
     - flush list
   * - large build with a few active series, 8 consecutive series at 100-cycle latency
     - ``top_large.test_large_short_traffic``, ``test_large_throughput``
     - clocks between header beats eight series apart, printed beside the target and the slot floor
   * - large build, eight active beams of three trials, interference in six beams at once twice in one period, a
       two-beam pair and lone pulses, ``COIN_BEAMS`` 3 and ``COIN_TRIAL`` 0, in the flag mode with the veto and in
       the drop mode
     - ``top_coin_large.test_large_coincidence_flag``, ``test_large_coincidence_drop``
     - none (each test asserts the flags and removals that the pulses were placed for, and prints the trigger
       latency against 4,096 clocks and the list latency against one block period)
   * - random interference over both beams, lone pulses and a pause of beam 1 for nine or ten periods, on three
       seeds that pick the mode, the veto, ``COIN_TIME`` and ``COIN_TRIAL``, two of them with a ring of 8 records
       drained every 8,000 clocks
     - ``top_coin_random.test_random_coincidence_seed671``, ``seed672``, ``seed673``
     - list dropped after its judgement (the test asserts flagged records, partial lists and, on the small ring,
       dropped lists)
   * - reset with two lists of beam 0 waiting in the coincidence stage (beam 1 stopped), then a new run over the
       same set indices with beam 1's pulse where beam 0's was
     - ``top_coin_reset.test_reset_with_lists_waiting``
     - none (the test asserts that the lists waited at the reset and that the new pulse meets no old key)
   * - large build, eight active beams of one trial, one of which stops after two periods while interference
       reaches four or five of the others, drop mode with the veto
     - ``top_coin_large.test_large_coincidence_stopped_beam``
     - none (the test asserts that the list limit forced lists out partial and that the drain judged the rest)
   * - every active beam closing its set back to back with a full list, a trigger on every record
     - ``top_measure.test_trigger_latency_worst``
     - trigger FIFO full while lists of other beams are still coming
   * - scattered pulses on the tau grid at S/N 15 to 128, every level, width, tau state and quarter-sample phase,
       some straddling a block boundary
     - ``top_tau.test_tau_lists``, ``test_tau_choice``, ``top_measure.test_tau_lists``, ``test_tau_choice``
     - none (each list case asserts that the block gives the model's lists, and each choice case the model's share of
       right tau choices against 90%)
   * - unscattered pulses at S/N 12 to 49 in the five periods after every series seeds, at every level with a
       coarser one above it, in two widths
     - ``top_toa.test_lists_equal_model``, ``test_arrival_target``, ``top_toa_large.*``, ``model.test_arrival``
     - none (the list case asserts that the block gives the model's lists, and each arrival case the share of
       pulses stamped within a quarter of a sample of their level against 95%)
   * - pulses of every level and tau state at S/N 400 to 600, far above the saturation edge, and the same at S/N 20
       to 50
     - ``top_tau.test_bright_pulse_sets_saturation``, ``test_ordinary_pulse_leaves_saturation_clear``
     - none (the tests assert that the cluster of every bright pulse is flagged as saturated and that no record of
       the ordinary pulses is)
   * - six scattered pulses on the tau grid at S/N 20 to 50 on two trials, short enough to run on the synthesized
       netlist (``make gls``, ``gls_tau``)
     - ``top_tau.test_scattered_pulses_short``
     - none (the test asserts that every pulse is reported with the model's time, trials, template and tau fields,
       and that at least one cluster carries a scattered tau)
   * - interference in both beams at one time over overlapping trials, beam 0's list first in one period and beam
       1's in the other, beside a pulse in beam 0 alone 40 raw samples later, in the flag and the drop mode
     - ``top_coin.test_interference_flagged``, ``test_interference_dropped``
     - list written in the flag mode and in the drop mode
   * - a pulse in one beam only, and pulses of the other beam one trial beyond the widened trial range or 24 raw
       samples later
     - ``top_coin.test_single_beam_pulse_not_flagged``
     - none (the test asserts that no record is flagged)
   * - beam 1 made of beam 0's samples moved exactly ``COIN_TIME`` later and ``2 * COIN_TRIAL`` trials up, and a
       second pair one trial further apart
     - ``top_coin.test_rule_edges``
     - none (the test asserts that the copy is exactly 16 raw samples late, the first pair flagged and the second
       not)
   * - a coincident pair whose beam 0 cluster is carried into the next list and whose partner is not
     - ``top_coin.test_carried_partner``
     - none (the test asserts that the later record is flagged and the judged partner is not)
   * - an active beam whose data stop for five periods while the other fills the record store, with the ring's
       write address channel held low for 5,000 clocks
     - ``top_coin.test_stopped_beam``, ``unit_coin.stopped_beam_forces_partial_judgement``
     - list judged partial for room in the record store
   * - a disable with lists waiting on the other beam and a carried cluster, which leave partial where their rule
       does not hold
     - ``top_coin.test_disable_with_waiting_lists``, ``unit_coin.drain_judges_waiting_and_flush_lists``
     - waiting list judged by the drain
   * - the same mixed traffic in the off, flag and drop modes, each compared with a second model that has
       coincidence off
     - ``top_coin.test_mode_off``, ``test_mode_flag``, ``test_mode_drop``, ``unit_coin.mode_off_passes_lists_unchanged``,
       ``flag_mode_marks_coinciding_records``, ``drop_mode_removes_flagged_records``
     - list written with the mode off, in the flag mode and in the drop mode, expired keys freed after a pass
   * - the trigger veto in both beam orders, with a lone bright pulse in the later beam, in the flag and the drop
       mode
     - ``top_coin.test_trigger_veto``, ``test_trigger_veto_dropped``, ``unit_coin.veto_follows_the_mask_at_pass_end``
     - trigger vetoed
   * - a ring of eight records left full in the flag mode, so that judged lists are dropped
     - ``top_coin.test_full_ring``
     - list dropped
   * - a key that has not expired, whose integer time equals a new record's modulo 2\ :sup:`32`, with the set
       indices 2\ :sup:`32` raw samples apart
     - ``top_coin.test_key_older_than_window``
     - none (the test asserts that the two times differ by exactly 2\ :sup:`32` and that neither record is flagged)
   * - a second run over the same set indices after idle, with a pulse on a key the first run left and a pair whose
       beam 1 list comes first
     - ``top_coin.test_new_run_after_idle``
     - none (the test asserts that the pulse is not flagged and the pair is)
   * - coincidence registers: reset values, out-of-range values, writes while enabled, under traffic and while
       draining
     - ``top_coin.test_coincidence_registers``
     - SLVERR for each rule
   * - a key store filled by one beam while the other is silent, one key past its room, then the silent beam's
       list on the freed key and on the next key of the same list
     - ``top_coin.test_key_store_room``
     - none (the test asserts the number of keys, and that only the pulse on the stored key is flagged)
   * - the veto with the trigger stream held until the trigger FIFO overflows
     - ``top_coin.test_veto_with_stalled_triggers``
     - the veto
   * - a reset while a list waits on the other beam, then a run over the same set indices
     - ``top_coin.test_reset_with_waiting_lists``
     - none (the test asserts that the waiting list never reached the ring, that the pulse on the old key is not
       flagged and that the new pair is)

Measurements
------------

``top_measure`` measures the requirements' targets on the large build and prints a table of every target with its
misses. In CI it runs short: about 40 injected pulses for the time and S/N targets, 40 scattered pulses for the tau
target, and three periods of back-to-back block sets for the trigger latency. ``top_tau`` measures the tau target on
the small build, which is the default test build, and checks the saturation flag. ``make measure`` runs both outside
CI on the simulator alone, with at least ``MEASURE_PULSES`` (240) pulses per target and ``MEASURE_PERIODS`` (8)
periods of back-to-back sets, and prints the tables from the logs.

The tau pulses are made over whole series rather than block by block, so that a pulse may straddle a block boundary
and every level of the build is used. They take every level, width and tau state in turn, a sub-sample phase of a
quarter level sample drawn at random, and the S/N bands below the saturation edge in turn (15 to 20, 20 to 30, 30 to
50 and 50 to 128), with the S/N uniform within its band. Pulses on one trial sit two filter lengths of their levels
apart. Pulses on adjacent trials are only kept clear of each other's clusters, which are far shorter than a filter
(at most 244 raw samples at level 5 of the large build in the model), and a beam gets at most K - 2 pulses in a block
set, so that top-K keeps every one of them. In the model, distances from three quarters to twice these moved the
share of right choices by no more than its own noise (600 pulses a build at each distance). The long run adds a
quarter as many scattered pulses above S/N 128, printed without a target, and half as many unscattered pulses for
the row that has no target.

A scattered pulse counts as right when the cluster nearest to it in time, among those whose trials include its own,
reports the injected tau in raw samples (the tau holder's level plus the log2 of its state's tau). The printed table
gives the injected tau state and level against the reported tau, then for each S/N band and for all bands below the
edge the share of right choices, its binomial standard error and the number of standard errors between the share and
the 90% target, and last the unscattered pulses reported with no tau. A test fails when any band below the edge, or
all of them together, misses the target.

The short runs are sized so that their result decides the target in every band. A sample whose share lies within
about one standard error of the 90% line passes or fails by chance, so we want the line at least two and a half
standard errors away in the band that decides. The small build's holder gives 65 to 77% a band, so 60 pulses a band
on the block are enough. The large build's holder sits at the line. On eight samples of 960 pulses through the model
(two placements, four seeds) it gave 89.6% at S/N 15 to 20, 90.7% at 20 to 30, 94.2% at 30 to 50 and 91.6% at 50 to
128, 1,920 pulses a band, and deciding a band 0.4 points from the line would take about 50,000 pulses. No sample
that CI can run decides it, and the case is listed among the known issues with its figures. Because the large build
takes about 8 seconds of wall time per series-block on the simulator on a loaded machine (a run of 240 pulses was
stopped by the 20-minute test limit), ``test_tau_lists`` runs 40 pulses on the block, every list of which must equal
the model's, and ``test_tau_choice`` takes the verdict on 1,200 further pulses a band through the model alone, which
puts the line at least 3 standard errors away from a band at 87% or below, or at 92.5% or above.

Each build thus has a list case that runs the pulses on the block and must give the model's lists, and prints the
tables of the clusters at the ports, and a choice case that takes the tau figure from the model alone and is listed
among the known failures. The small build's choice case takes the very pulses of its list case, so its figure is the
block's as long as the list case passes. ``make measure`` runs both cases on its longer plan, and its choice cases
take the pulses of the list cases in both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 22 16 14 18

   * - case
     - pulses deciding
     - share expected a band
     - standard error a band
     - wall time, loaded machine
   * - ``top_tau.test_tau_lists`` and ``test_tau_choice`` (small build)
     - 240 on the block and the same 240 on the model, 60 a band
     - 65 to 77%
     - 5.5 to 6.2 points
     - 148 s and 6 s
   * - ``top_measure.test_tau_lists`` and ``test_tau_choice`` (large build)
     - 40 on the block, then 4,800 on the model, 1,200 a band
     - 89.6 to 94.2%
     - 0.7 to 0.9 points
     - 201 s and 51 s

``model.test_tau_study`` measures the tau choice of both builds in the reference model alone, over pulses at every
level, width, tau state and sub-sample phase.

``top_toa`` (small build) and ``top_toa_large`` measure the time-of-arrival target at the ports. A run is a seed
period, five periods of pulses and a closing period, and its first blocks carry the first-block flag, so every series
seeds again. Each pulse sits 60 to 160 raw samples into a 256-sample block (scaled with the block length), in white
noise of sigma 100 with ``DET`` at 0x800, and a set holds at most K/2 of them, never on neighbouring trials. A pulse
is matched to the brightest cluster whose trials hold its own and whose time lies within one filter length of its
level, and it counts when that cluster stamps it within a quarter of a sample of that level. The block
runs four such runs in the small build and one in the large build (40 pulses each), and its lists must equal the
model's. ``model.test_arrival`` takes the verdict on 3,000 pulses a build through the model alone, and it misses
when the lower end of the share's 95% interval is below the target.

``make test-top_coin_large`` prints the trigger and list latencies with coincidence on, on the large build. The
list latency is counted from the close of the set whose pass let the list be judged to the list's last ring write
response, and lists judged at the drain are not timed. On seeds 631, 641 and 651 (flag, drop, stopped beam) the worst
trigger came 637, 645 and 631 clocks after its set closed (limit 4,096), and the worst list 786, 745 and 694 clocks
after the close that completed its judgement (limit one block period, 25,165,824 clocks). The traffic is light, so
these figures say little about a loaded block.

Context records and storms
--------------------------

The testbench reads the context records that the block writes, so it has its own CRC-32/MPEG-2
(``dv/tb/mfb_ctx_record.py``), written from the specification and checked against its check value for ``123456789``.
In every top-level test the context memory checks each complete write burst against it, together with the magic,
series, epoch and sequence fields of the framing beats and the unused bits. The peak look-back's unused bits are not
checked, because the specification gives no beat count for it. ``top_context.test_record_check_word`` makes sure
that the check saw every writeback and that each record's sequence counts up from 0. The other context cases change
the memory behind the block, and the model is told which record became absent.

The storm cases drive a square wave at every level, each with twice the period and a quarter of the height of the one
below, so that every level alternates on every level sample. With the detection and trigger thresholds at their lowest
value every local maximum is a candidate, and the small build then sees about 228 candidates a series-block of the 240
that the specification allows. The first case links everything into a few large clusters, and the second has a time
link of zero, which keeps the table full and closes an entry early for most candidates. Few lists come out of either,
so the record comparison is short, and the weight of these cases is on the counters and on the datapath slowing down
without a loss.

Cross-beam coincidence
----------------------

The coincidence tests (``top_coin``) run the small build with both beams active and eight trials a beam (nine in
``test_rule_edges`` and all sixteen in ``test_stopped_beam``), and compare the ring, the triggers and every counter with
the model, as the other top-level tests do. Beside that, each case checks from the ring alone what its stimulus was
built for: the mask and interference bit of the records it placed, the header counts against the records that follow,
and the four coincidence counters against the headers. A case whose stimulus misses its situation (a cluster that was
not carried, a copy that is not where it was put) fails rather than passes.

Most pulses are placed by hand over one or three adjacent trials and at least 146 raw samples before the block end,
so that they are not carried. Where a test needs exact times, beam 1 is built from beam 0's samples. Every beam-1
series gets the blocks of one beam-0 series a fixed number of trials away, and in the period with the pulses they are
rolled late by a multiple of 8 raw samples. Both series then hold the same statistics and history, so beam 1's
clusters are beam 0's moved by exactly that much. ``test_rule_edges`` puts a pair exactly on ``COIN_TIME`` and
``2 * COIN_TRIAL`` this way, and ``test_key_older_than_window`` a pair whose integer times are 2\ :sup:`32` apart.

The trigger stream is always ready in these tests, so a trigger leaves in the clock in which it is offered, except in
``test_veto_with_stalled_triggers``, which holds it until the trigger FIFO overflows and prints its trigger latency
without the limit. Every case prints two latencies. The trigger latency runs from the clock in which the last beat of
the trigger's block set is accepted to the trigger's second beat, and must stay within 4,096 clocks. The list latency
runs from the close of the block set that completes the list's judgement to the list's last write response. That set is
the latest of the list's own set and, for every other active beam, that beam's first set at or above the list's index.
In the flag and drop modes the list latency must stay within the small build's block period (256 raw samples at 64 us,
6,291,456 clocks). Flush lists and partial lists have no such set and are not timed.

The mode tests run one mixed traffic three times. A second model with coincidence off takes the same beats. The off
mode must equal it bit for bit, the flag mode must equal it once the coincidence fields are cleared, and every list of
the drop mode must be its list less the removed records.

The latencies below were printed by ``make test-top_coin`` on the simulator, with every case passing. Set closes in
these tests follow each other as fast as the stream allows, so the list latency is mostly the pipeline behind the
last block of the completing set. The one long list latency is beam 1's second list in
``test_disable_with_waiting_lists``, whose rule held after its own pass but which waited behind a partial list until
the drain, about 4,000 clocks later.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - case
     - worst trigger latency (limit 4,096)
     - worst list latency (limit 6,291,456)
     - partial lists, flush lists left out
   * - ``test_interference_flagged``
     - 591 of 6
     - 630 of 8
     - 0
   * - ``test_interference_dropped``
     - 591 of 6
     - 627 of 8
     - 0
   * - ``test_single_beam_pulse_not_flagged``
     - 592 of 6
     - 632 of 10
     - 0
   * - ``test_rule_edges``
     - 586 of 4
     - 628 of 6
     - 0
   * - ``test_carried_partner``
     - 581 of 2
     - 610 of 8
     - 0
   * - ``test_stopped_beam``, beam 0's sets at least 7,680 clocks apart, the ring stalled for 5,000
     - 612 of 24
     - 719 of 9
     - 2
   * - ``test_disable_with_waiting_lists``
     - 588 of 3
     - 4,406 of 4
     - 1
   * - ``test_mode_off``
     - 583 of 13
     - 587 of 8
     - 0
   * - ``test_mode_flag``
     - 605 of 13
     - 650 of 8
     - 0
   * - ``test_mode_drop``
     - 605 of 13
     - 642 of 8
     - 0
   * - ``test_trigger_veto``
     - 586 of 4
     - 627 of 8
     - 0
   * - ``test_trigger_veto_dropped``
     - 586 of 4
     - 623 of 8
     - 0
   * - ``test_full_ring``, six of ten lists dropped
     - 597 of 12
     - 626 of 4
     - 0
   * - ``test_key_older_than_window``
     - 588 of 4
     - 623 of 7
     - 0
   * - ``test_new_run_after_idle``, first and second run
     - 574 of 1, 585 of 3
     - 607 of 4, 623 of 4
     - 0
   * - ``test_coincidence_registers``
     - 581 of 2
     - 614 of 4
     - 1
   * - ``test_reset_with_waiting_lists``, after the reset
     - 585 of 3
     - 622 of 4
     - 0
   * - ``test_key_store_room``
     - 625 of 35
     - 803 of 3
     - 9
   * - ``test_veto_with_stalled_triggers``
     - not timed, the stream was held
     - 681 of 10
     - 0

Formal proofs
-------------

SymbiYosys proves the properties that simulation misses most easily. Each property is written as an immediate
assertion for the proof and again as concurrent SVA in a bound checker for simulation. ``make ci`` runs every job, each
with a fifteen-minute limit (``FORMAL_TIMEOUT``), and an undecided proof fails.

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
   * - ``mfb_sel_index``
     - the selector's winning index on a valid slot names one of the build's templates, the rule that the proof of
       mutant m19 assumes
     - PDR, unbounded
   * - ``mfb_out_ring``
     - the ring fill never exceeds the ring size (sizes 2 to 8, the tail moving forward by at most the fill)
     - k-induction, unbounded

Coincidence stage
~~~~~~~~~~~~~~~~~

The coincidence jobs run ``mfb_coin`` in a harness (``dv/formal/mfb_coin_formal.sv``) that sends any lists of the
active beams from top-K, holds each beat until it is taken, stalls the ring writer at will, and runs, drains and idles
the stage as the register file does. The coincidence registers are fixed for a whole run. The jobs use the small
build with one kept cluster a list (``dv/formal/mfb_coin_build.vh``), so the stores keep their rules of size with
eight keys, eight record slots and eight lists. BMC runs from reset. The times below were measured with
``make -j2 formal-coin`` on a machine of eight cores shared with other runs (a load average of about 20), as wall time
and as the job's CPU time on one core.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - job
     - property
     - kind
     - time (wall, CPU)
   * - ``mfb_coin_order``
     - in the flag and drop modes every list that enters leaves exactly once and in arrival order, with its header's
       set index, beam and flags, and with the count it came with (flag mode) or no more (drop mode); every list
       leaves framed by its header's count, and the stage is never idle with a list inside
     - bounded, depth 36 clocks
     - 3 min 11 s, 55 s
   * - ``mfb_coin_order_off``
     - the same with the mode off, where the stage also compares, judges and triggers nothing
     - bounded, depth 24 clocks
     - 6 min 22 s, 188 s
   * - ``mfb_coin_judge``
     - a list is judged only after its own pass, never in the clock of a pass end, in arrival order, and partial
       exactly when some other active beam's latest set index, as the passes that have ended left it, is below the
       list's own; a pass ends only when its key reads, compares and write-backs have all finished
     - bounded, depth 36 clocks
     - 1 min 21 s, 57 s
   * - ``mfb_coin_cover``
     - reached: a list judged by its rule, a list judged partial at the drain, a list written in each mode, a vetoed
       trigger, a watched list leaving after an earlier one, and idle after the drain
     - cover, all reached by step 31 of at most 34
     - 31 s, 23 s
   * - ``mfb_coin_forced``
     - reached: a list judged partial because a new list finds the record store full, with beam 1 silent and the
       ring writer stalled
     - cover, reached at step 116 of at most 120
     - 2 min 10 s, 120 s

We had to narrow the proofs to reach these depths, and each narrowing leaves something out:

- The proof jobs cut the compare pipeline (``mfb_coin_pass``) and the key store's read data loose, so any compare
  result, expiry, write-back and judged mask can come back, with the pipeline's five-stage timing kept. The order and
  the judgement are therefore proved for every mask, but the masks themselves are checked only by the unit and
  top-level tests. The cover jobs run the real pipeline.
- In ``mfb_coin_order`` and ``mfb_coin_judge`` the set indices take 64 values, three free bits in each 32-bit half
  (bits 8 to 10 and 31 to 33), so the split compares still see carries between the halves.
- Lists hold at most one record, and the mode is fixed for a run, so a change of mode at idle is not covered.
- A forced judgement needs four lists waiting in the record store, which takes more than 100 clocks, far beyond the
  proof depths. ``mfb_coin_forced`` shows that the harness reaches it, and ``unit_coin`` and ``top_coin`` test it, but
  no proof covers it.
- The mode off has a job of its own at a smaller depth. Its pass-through takes a beat every clock, so far more lists
  pass in the same number of clocks, and with all three modes in one job the proof had reached only 16 clocks after
  several minutes. Since the mode-off beats go through the emitter's queue, this job takes the longest.

Within these depths the first lists are judged by their rule from clock 17 and leave from clock 21, so the proofs
follow the first few lists of a run through their judgement and out of the stage. As a check that the proofs can fail, two faults were
planted in a copy of ``mfb_coin.v`` and run at depth 30: the lower half of the judgement's set-index compare made
strict failed ``mfb_coin_judge`` at step 26, and the emitter started from the oldest waiting list instead of the
oldest judged one failed ``mfb_coin_order`` at step 21.

The same properties run as concurrent SVA in ``dv/sva/mfb_coin_checker.sv`` in every simulation of the stage, where
the order queue holds 64 lists and the judgement rule uses the full set index.

The context ordering was also model-checked in Murphi before its RTL was written (``ctx_model.rst``, ``make model``,
outside CI).

FDMT front end
~~~~~~~~~~~~~~

The second stage's read-after-write rule is proved on the proof build (``dv/formal/mfb_fdmt_sum_build.vh``): two
beams, two sub-bands of four channels, T = 32, eight trials, R = 128 and caches of six beats. The harness
(``dv/formal/mfb_fdmt_sum_formal.sv``) sends spectra, written-through updates and restart markers as the input and turn
units may send them, the memory answers with any timing, data and response, and the output takes samples at any clock.
We prove the rule in the two parts in which the specification states it, each in a job of its own. A block set starts
only when its span is written through in its own run (the current run, or the run before for a set that the last
restart kept), and every read burst ends at or below the beat holding the span's last spectrum. The bound checker
asserts both parts at every read burst in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 25 45 15 15

   * - job
     - property or target
     - kind
     - time (wall, CPU)
   * - ``mfb_fdmt_sum_raw``
     - every set starts with its span written through in its own run, and the plan's derived tables are settled
       before the first set starts
     - bounded, depth 27 clocks
     - 6 min 4 s, 338 s
   * - ``mfb_fdmt_sum_raw_reads``
     - every read burst ends at or below the beat holding its set's last spectrum
     - bounded, depth 32 clocks
     - 3 min 54 s, 220 s
   * - ``mfb_fdmt_sum_raw_kept``
     - reached: a read burst of a set that a restart kept, after the restart's marker
     - reached at step 24
     - 1 min 0 s, 56 s
   * - ``mfb_fdmt_sum_raw_restart``
     - reached: a read burst of a set of the run that a restart opened after an earlier run
     - reached at step 30
     - 2 min 32 s, 144 s
   * - ``mfb_fdmt_sum_guard``
     - the ring guard: no trial starts on a window whose beam admitted an index at or above its first sample plus R
       before the window's last beat was in
     - bounded, depth 18 clocks
     - 40 s, 33 s

The two reach jobs assert that their read never happens and expect that assertion to fail (``expect fail``), so a
change to the harness or the RTL that takes either read out of its bound fails CI. The earliest set starts at step
19 and its first read burst comes at step 24, which is also where the kept set is read. The set read at step 30 starts
at step 25. Within their bounds the two proofs therefore see the start and the reads of a set of a first run, of a
set kept by a restart and of a set of the run after a restart. The times were measured with ``make -j3 formal-fdmt`` on a
machine of eight cores shared with other runs (a load average of 6 to 14), as wall time and as the job's CPU time on
one core.

The environment is narrowed as follows, and every narrowing is a legal setting of the RTL's parameters, registers and
plan:

- Both beams are active with all eight trials, and the disable, the mask swap and the turn unit's lost ranges are never
  used.
- Indices stay below 4,096. The harness drives 12-bit indices and ties the upper bits to zero.
- The plan is the generator's for eight channels, eight trials, two levels and T = 32 with the band's top at 32 channel
  widths (level-2 row counts 4 and 5, row ratios 25,794 and 39,742, offset ratios 25,794 and 65,536). The plan tables
  hold it from reset, as after a write before the first spectrum, and the job asserts that the derived first rows (0
  and 4) and last offsets (3 and 7) are settled by clock 6 and that no set starts before then.
- Spectra arrive from clock 4, indices rise within a run, and a restart may go to any index. One restart per beam may
  wait for its marker at a time. The marker comes at least five clocks after the restart's admission, before any update
  of the new run, and, when the restart ends a run, only once that run is written through to its newest index. A
  spectrum admitted in the marker's own clock belongs to the run that the marker opens.
- The turn unit's updates rise within a run and never pass the newest index of the run it reports.

Checking the written-through part at every read burst did not get past step 24 in five minutes with ``abc bmc3``, nor
with boolector, yices or bitwuzla, while the same check at the set's start reaches step 26 in the time above. Between a
set's start and its last burst the written-through index only rises within the set's run, and a restart that does not
keep the set stops its fetch four clocks after the restart's admission, before its marker can come. The proofs therefore
leave one link to simulation: that a set whose start met the rule still meets it at each of its bursts, which the
checker asserts at every burst.

As a check that the proofs can fail, two faults were planted in a copy of the RTL. In ``mfb_fdmt_sum_fetch.v``, a window
that ends one beat later, so that a fetch reads one beat past the beat of the span's last spectrum, failed
``mfb_fdmt_sum_raw_reads`` at step 24. In ``mfb_fdmt_sum_sched.v``, a block made ready one spectrum before its span is
written through failed ``mfb_fdmt_sum_raw`` at step 19.

Mutants
-------

Thirty one-line faults were drawn once across the bank's units, half in control logic, and later draws added rows in
place of the five that left and for each further block (``dv/mutants/table.tsv``, 58 rows). Each is applied to a
copy of the RTL and run against the test named in its row. m31, m19 and m22 survive their tests and are proved
equivalent to their units by tools, as ``dv/mutants/README.rst`` explains, and so are m49 and m53 of the coincidence
stage (below), so no row of the bank is waived. m55 of the FDMT front end is waived, because the
restart-marker count that it changes cannot reach the changed compare (``dv/mutants/README.rst``). ``make mutants`` runs the units listed in ``dv/mutants/enabled.txt``, prints the counts over the
whole table and for each design after the entries, and fails when a design has more than two waived rows. The five
rows that left the table were each run again on the last commit that held their lines and were killed there, so
none came back.

The coincidence stage has eight rows of its own, m46 to m53, drawn with ``draw.py --block coin`` over ``mfb_coin*.v``
and the lines of the ring writer and the register file that the coincidence work changed (four control and four
datapath rows, five in the stage and three in the register file). Each was run with ``make mutant-ID`` on the tree
that merged the stage's latest RTL. Six are killed, m48 only by a case added for it. m49 and m53 survive
``unit_coin`` and are proved equivalent to the stage by k-induction, in jobs that ``make mutant-m49 mutant-m53`` runs
after the test (``dv/mutants/equiv/m49.sby`` and ``m53.sby``, with the shared miter ``coin.sv``).

The miter starts both copies from the same power-up values and states the invariants itself, because from
independent power-up values ``abc pdr`` has to find the equality of every stored record on its own and does not
finish (15 and 22 minutes without a result, and 17 with every register that has no reset value started at zero). Every
register and store word of the two copies agree, except m49's record count until a header has been taken since reset
and m53's record-store words in slots not written since reset. Further invariants of the stage show why those
differences never reach a port: before the first header the stage is idle with no pass in flight, the emitter reads
only slots written since reset, and the slot written last holds its record. The solver (bitwuzla) then closes the
induction at depth 2.

m53 holds with any inputs. m49 holds under three rules of the bank, which the miter assumes and the stage's checker
asserts in every simulation (``a_in_framing``, ``a_mode_at_idle`` and ``a_idle_no_list``): a list starts with its
header, the mode changes only while idle or in reset, and while idle no list is offered or half taken. The proof
allows more than the bank does, because the mode may also change while the stage still holds lists, and takes any
mode value, 3 included.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - result
   * - ``m49.sby``, build with one kept cluster a list
     - proved, k-induction at depth 2, unbounded, in 50 s (26 s of processor time) on a loaded machine, and
       ``make mutant-m49`` with its test in 80 s
   * - ``m53.sby``, same build
     - proved, k-induction at depth 2, unbounded, in 1 min 50 s (46 s of processor time), and ``make mutant-m53``
       with its test in 149 s
   * - the same miter on the small build (four records a list), run by hand
     - both proved, m49 in 2 min 24 s (1 min 40 s of processor time) and m53 in 4 min 12 s (3 min 37 s), and in
       about twice that under a heavier load, too long for CI
   * - ``sby -f m49.sby cover`` (the cover task, run by hand), depth 30
     - under m49's rules a list with a record is judged by its rule at step 23, a pass finds a coinciding key at step
       25, and a judged list with a record leaves the record store at step 26, all three within 17 minutes
   * - m48 planted in m49's job and m46 in m53's job, run by hand
     - neither proof passes (the induction step breaks the asserted equality of the flag counter event and of the
       record step), so the miter does not pass a mutant that a test kills

The jobs use the build with one kept cluster a list (``dv/formal/mfb_coin_build.vh``), as the stage's other proofs
do. The mutated reset branch of m49 keeps the count, which the formal front end reads as an asynchronous load of the
register's own value, a loop that the solver refuses. ``equiv/hold.v`` maps such a register to one that holds while
reset is asserted, as the simulator runs it.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - row
     - fault
     - result
   * - m46
     - the record step starts at all ones when a list enters the store
     - killed by ``unit_coin`` (three cases)
   * - m47
     - the flagged-record counter's step gets its upper bits set
     - killed by ``unit_regs`` (three cases)
   * - m48
     - the flagged-record event loses its reset value
     - survived the first run, then killed by the new case
       ``unit_coin.outputs_quiet_from_power_up_through_reset``, which checks every counter event, list beat and
       trigger from power-up through reset
   * - m49
     - the compare registers' record count loses its reset value
     - survived ``unit_coin``, proved equivalent by ``m49.sby`` (every header sets the count to zero before any other
       use)
   * - m50, m52
     - ``COIN_TRIAL`` and ``COIN_BEAMS`` read back with an upper bit set
     - killed by ``unit_regs`` (three cases each)
   * - m51
     - the key's mask is ANDed with the arriving beam's bit instead of ORed
     - killed by ``unit_coin`` (three cases)
   * - m53
     - the record store is written on every clock
     - survived ``unit_coin``, proved equivalent by ``m53.sby`` (the extra writes put the last record back at its own
       slot, or after a reset write a slot that the next lists write before they read it)

Continuous integration
----------------------

``make ci``, which ``.ci/run`` calls once it has installed its packages, runs every check as an entry of its own and
ends with a summary. Each entry records its wall time, and the summary lists the entries longest first before the
totals, so every run shows where its time went.

A case that fails for a known reason is listed in ``dv/known_failures.txt`` and reported as known, counted in neither
total. An entry names exactly one case (``top_tau.test_tau_choice`` covers that case on the simulator and on
Verilator, and nothing else), and a listed case checks only the figure that its reason gives. The lists' comparison
with the model, the counters and any other check of the same stimulus go in a case of their own that must pass. No
entry covers a run's own outcome either: a bound checker's assertion (recorded as ``TEST.CASE.simulator``), a crash, or
a run past its time limit always fails. In the models' pytest checks a listed figure raises its own exception, and only
that exception is marked as an expected failure.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - entry
     - what it runs
   * - ``verilate-TOP-BUILD``
     - builds one Verilator model, shared by every test with that top and build
   * - ``sim-TEST``, ``sim-TEST.CASE``
     - one test on the simulator, or one cocotb test of a test registered with ``_SPLIT := 1``
   * - ``verilator-TEST``, ``verilator-TEST.CASE``
     - the same on the Verilator model, for the tests and cases chosen below
   * - ``lint-*``, ``elab-*``
     - lint and elaboration of each build
   * - ``mutant-ID``, ``formal-JOB``
     - one mutant against its test, one proof
   * - ``coverage-rtl``, ``coverage-covers``
     - line and branch coverage, and the test plan's cover points

Each Verilator model is built inside an entry of its own (``ci-model-TOP-BUILD``), which then runs the model's tests
in the same job slots, so that they start as soon as the model is ready. A parallel make passes over its goals in
order and comes back to a goal that waited for a prerequisite only after it has started all the others, so a test
that named its model as a prerequisite would start near the end of the run. The model entries share the job slots
with the simulator entries, lint, elaboration, proofs and mutants. The large build's top-level model starts first,
because it takes longest, and the other entries follow, the longest first (``CI_LONGEST`` in the ``Makefile``), so
that the eight cores stay busy until the last minutes. The coverage entries wait for every model entry. Every
top-level test is split into one entry per cocotb test, because a cocotb test resets the block and
starts again, and a split test no longer runs its cases one after another on one core. The entries are read from the
``@cocotb.test`` functions of the test's modules at every run, so a new case gets its own entry without any list to
update. On Verilator, a split test runs only the cases named in its ``_VERILATOR_CASES`` (below), so a new case runs
on the simulator alone until its coverage has been looked at.

Testbench cost
~~~~~~~~~~~~~~

A top-level case spends its CPU time in two places, the simulator evaluating the design and the testbench's Python,
which wakes at every clock edge. A sampling profile of ``top_framing.test_short_block_by_tlast`` on the simulator put
about 60% of the case's CPU time in the simulator and its compiled design and about 35% in Python. Verilator
evaluates the design far faster, so there the Python share is larger. The testbench keeps the Python side cheap in
three ways, none of which changes what it drives or checks:

- Monitors read a port through a reader from ``dv/tb/mfb_handles.py``, resolved once, that parses the simulator's
  bit string instead of building a ``LogicArray``. An unknown bit still raises, as ``int()`` of the value did. The
  front end's output check still reports unknown bits, and its memory still stores them as zeros.
- The three top-level environments run their clock in the simulator (``impl="gpi"``) rather than in a coroutine
  that woke Python twice a cycle.
- cocotb rewrites the assertions of every module that a test imports, numpy's and scipy's included, and it parses
  each of them again in every run. The ``Makefile`` limits this to the modules under ``dv/``
  (``COCOTB_REWRITE_ASSERTION_FILES``), which saves about six CPU seconds in every test that imports the bank's
  model.

The entries that take longest, six to eleven minutes each (the front end's large case ``sim-fdmt_large``, the
model's self-check ``sim-model``, the front end's system case, the proof ``mfb_fdmt_sum_raw`` and mutants m58 and
m56), start right after the three top-level models (``CI_LONGEST``). A parallel make would otherwise reach them only
when most of the run is over.

Second simulator
~~~~~~~~~~~~~~~~

Verilator runs a test for the line, branch and cover point figures, and its own model build costs far more than the
run itself (about 1,300 CPU seconds for the small build's coverage model against 10 to 50 for one top-level case). A
top-level case therefore runs on Verilator only where it adds coverage. The unit tests stay on Verilator as they are
registered, and so do the reset tests (``top_reset``, ``vrb_reset``), because reset in mid-traffic is where the two
simulators' start states and scheduling differ most (the context checker's reset assertion failed first on
Verilator). The other top-level cases are chosen by ``make coverage-choice``, which runs every case of every test of
``mfb_top`` and ``mfb_vrb`` on the coverage models and picks the cheapest set that hits every line, branch and cover
point that the whole set hits. ``doc/coverage.rst`` describes how it counts and picks. The registrations keep the
chosen cases in ``_VERILATOR_CASES`` and set ``_VERILATOR := 0`` for the tests that add nothing.

The choice was made with seed 1 from 144 runs (the 108 top-level cases of the bank and the controller and the 36
unit entries), with the bank's RTL before ``mfb_coin`` and the controller's after its second round of timing cuts.
``top_measure.test_tau_choice`` misses its target on Verilator as on the simulator and is a known failure. The
system test (``vrb_system``) is not part of the choice (see ``doc/coverage.rst``). Together the 144 runs hit 1,382
line points, 2,597 branch points and 47 of the 48 cover points of the two blocks, and the kept unit and reset runs
alone hit 1,278, 2,404 and 17 of them. The chosen cases hit the rest. The point that no run hit is the controller's
reset with a write and a read burst outstanding. ``vrb_reset.test_reset_in_mid_traffic`` hits it, because it watches
the AW, B, AR and R handshakes at the ports and resets only at a clock where a write burst (AW taken, B not yet) and
a read burst (AR taken, last R beat not yet) are both open.

The table gives each chosen case's wall time in the choice's run and the points that it alone hits among the chosen and
kept runs.

.. list-table::
   :header-rows: 1
   :widths: 58 12 10 10 10

   * - case
     - seconds
     - lines
     - branches
     - cover points
   * - ``review_datapath.test_review_baseline_step``
     - 24
     - 4
     - 0
     - 0
   * - ``review_datapath.test_review_gap_after_rising_pulse``
     - 21
     - 0
     - 0
     - 1
   * - ``review_datapath.test_review_short_negative_baseline``
     - 24
     - 0
     - 1
     - 0
   * - ``review_cluster.test_review_disable_with_carry``
     - 34
     - 0
     - 1
     - 0
   * - ``review_cluster.test_review_missing_trial_with_carry``
     - 29
     - 1
     - 1
     - 1
   * - ``top_regs.test_refused_writes``
     - 13
     - 0
     - 0
     - 4
   * - ``top_regs.test_reset_values``
     - 16
     - 4
     - 3
     - 4
   * - ``top_regs.test_strobes_interrupts_and_counter_clear``
     - 17
     - 1
     - 0
     - 0
   * - ``top_corner.test_constant_input``
     - 91
     - 2
     - 1
     - 0
   * - ``top_corner.test_full_ring_trigger_stall``
     - 138
     - 0
     - 0
     - 1
   * - ``top_corner.test_ring_write_errors``
     - 79
     - 0
     - 1
     - 0
   * - ``top_swap.test_swap_settles_when_the_old_list_is_dropped``
     - 94
     - 0
     - 1
     - 2
   * - ``top_swap.test_swap_while_a_header_is_held_disabled``
     - 111
     - 1
     - 3
     - 0
   * - ``top_context.test_write_error_single_series``
     - 49
     - 0
     - 1
     - 0
   * - ``top_order.test_order_break``
     - 98
     - 0
     - 1
     - 0
   * - ``top_order.test_out_of_range_header``
     - 74
     - 0
     - 1
     - 0
   * - ``top_measure.test_trigger_latency_worst`` (large build)
     - 180
     - 52
     - 75
     - 0
   * - ``top_storm.test_dense_storm_full_table``
     - 118
     - 3
     - 5
     - 0
   * - ``vrb_dump.test_dispersed_levels``
     - 14
     - 0
     - 0
     - 1
   * - ``vrb_states.test_frames_across_32_bits``
     - 5
     - 0
     - 1
     - 0
   * - ``vrb_restart.test_restart_with_dropped_packet``
     - 4
     - 0
     - 0
     - 1
   * - ``vrb_regs.test_counters_and_interrupt``
     - 3
     - 1
     - 1
     - 0
   * - ``vrb_regs.test_writes_refused_while_draining``
     - 4
     - 1
     - 1
     - 3
   * - ``vrb_input.test_framing_errors``
     - 2
     - 1
     - 0
     - 0
   * - ``vrb_input.test_late_packets_and_gaps``
     - 2
     - 1
     - 0
     - 0
   * - ``vrb_large.test_large_rates`` (large build)
     - 14
     - 0
     - 9
     - 0
   * - ``vrb_random.test_random_seed102``
     - 7
     - 2
     - 8
     - 4
   * - ``vrb_top_smoke_large`` (large build)
     - 2
     - 0
     - 1
     - 2

The large build's cases carry most of the points that only one case hits, because Verilator names a module by its
parameters, so the large build's copy of a parameterized unit has points of its own. Of the six cases on the large
bank, ``top_measure.test_trigger_latency_worst`` hits the most of them, including a line and a branch of
``mfb_clus_trace`` that no other case reaches. ``vrb_large.test_large_rates`` and ``vrb_top_smoke_large`` are the
only cases on the large controller's model. Two cases of nearly equal worth
can trade places between runs, because the times are wall times (``vrb_states.test_frames_across_32_bits`` took the
place of ``test_frames_near_the_top_of_the_index`` when the controller's cases were run again).

The cross-beam coincidence unit (``mfb_coin``), the controller's ``vrb_corner`` cases and the FDMT front end's
cases are not in the choice's data. ``top_coin`` runs ``test_coincidence_registers``, ``test_rule_edges`` and
``test_key_older_than_window`` on Verilator, chosen as its shortest cases, ``vrb_corner`` runs all its cases there,
and the front end's Verilator cases were picked by hand for its cover points.

Every case that leaves Verilator still runs on the simulator with the same checkers, so no check is lost. The choice
rests on one set of data, so when a coverage figure drops after an RTL change, ``make coverage-choice`` is run again
and its printed settings are copied into the ``test.mk`` files.

Time of a run
~~~~~~~~~~~~~

Each simulation, build step and proof runs on one core, so a complete run is limited by the CPU time of all its
entries spread over the eight cores and by its longest chain, the large bank's Verilator model followed by its
case. The time of the last complete run is given in the README (Checks run on this tree).

Verilator writes the set-up of every coverage point into one function of about 16,000 lines
(``_configure_coverage``, in a slow file), and the compiler took 870 CPU seconds over its file at ``-O1`` and 14 at
``-O0``. The slow files hold only what runs once at the start, so those of a split model are compiled at ``-O0``
(``VERILATOR_OPT_SLOW``). The large build's coverage model then took 622 CPU seconds in all instead of about 1,790.

Ring-buffer controller
----------------------

The voltage ring-buffer controller (``mfb_vrb``) has its own reference model (``dv/vrb/model``) and testbench
(``dv/vrb/tb``), both written from its interface specification and the port list of its top, without reading the units.
Its tests run on the simulator from a random initial state with the controller's bound checkers, each under a clock
limit and a watchdog that fails the test when no port moves for 20,000 clocks with work pending.

The testbench checks that every ready and valid output is low through reset and at the first two edges after it, and
that the ports that never wait (``s_axis_volt_tready``, ``m_axi_bready``, ``m_axi_rready``) are ready from the fifth
edge on. Before the first reset falls, the testbench sets the reset synchronizer's two flops high, so that the reset
reaches the units as a falling edge on any seed. The units' checkers arm at that edge, and every flop is clear before
the first clock edge.

Model
~~~~~

The controller's outcomes depend on when things happen at its ports (a header accepted while a read is in flight, a
frame landing during a wait), so the model is not fed stimulus as the test queues it. The testbench stamps every
transfer on every port with the clock edge at which it happened, and at the end of a test the model replays them all in
clock order: voltage and trigger beats, register writes (the edge of acceptance and the edge at which the response was
first offered), the memory's read data and responses, and the dump beats. Within one edge, the model first runs the
checks that use the state before the edge (a register write's rule, the recheck at a read's last data beat, a read
request, a dump beat), then takes the input beats, the write requests and responses, and last the effect of register
writes. This is the specification's order for the recheck, for the enable and for a counter event that meets a counter
clear.

A window register write accepted at or before the edge of a trigger's second beat is applied before that trigger's dump
starts, even when its response is offered later, as the specification requires where a write and a trigger meet.

The model predicts every write burst (address, beats and order, the tag only after its data's OKAY) and checks each one,
and it checks that every read is a tag read followed by the data read of the same slot, decided while its frame had
landed (at some clock between the dump's trigger and the tag read's issue). For every packet of every dump it decides
the state. A packet that was read gets its state from the read exactly: the recheck against the headers accepted
before the last data beat, the error responses, and the tag that came back compared with the expected one. The first
packet of a dump whose trigger found the block idle is decided at the clocks that the specification gives (Wait
timing): the model steps through its tests from 27 clocks after the trigger, every third clock, each against the
headers and write responses that the specification lets it see, and gives exactly one state, or a read. Any other packet that was not read was
decided at a clock that the ports do not show, somewhere between its dump's trigger and its packet beat. For those the
model takes every clock in that range at which the beam's frame state changed, less 12 clocks of slack, and allows
each state that a decision at one of them would give. A test fails if the block's state is not among them, and a test
that avoids the boundaries also fails if more than one was possible (``assert_clean``).

Packets dropped for want of room in the packet FIFO are not visible at the ports either. The model infers them from the
write stream, which must carry the complete packets in order, so a packet passed over was dropped. Only the tests that
fill the FIFO allow that, and there the drop counter is compared with the model's count. The model then applies the
specification's rule to every header: a packet holds its place up to the edge at which W accepts its last data beat
but one, or up to the header that ends it short, and a header finds room unless two earlier packets still hold
theirs. A drop that the rule does not give, and a kept packet that the rule drops, are both errors.

Register writes that need idle are checked against the clock rule of the specification, which keeps a dump in
progress up to the edge after the one that accepts its trailer.

Timing at the boundaries
~~~~~~~~~~~~~~~~~~~~~~~~

Four clock rules of the specification are tested at their boundary by ``vrb_corner``, on the small build, with
the model exact there and each test asserting the rule's outcome itself as well:

* ``test_wait_ends_at_its_limit`` sends triggers to an idle block whose first packet waits for a frame that lands
  with a tag response 55 to 57 clocks after the trigger, under limits of 30 to 34 clocks. The other channels point far
  above the stream and wait out the limit. It covers a read at the very test where the limit runs out, a not written
  there, and a response that shows at a test exactly seven clocks later, or a clock too late for it.
* ``test_wait_sees_a_landing_header`` does the same for a frame whose packet has ended its writes before the trigger,
  so that the header of the frame two above completes the landing, 47 to 60 clocks after the trigger under limits of
  31 and 1,000 clocks. It covers a header that shows at the last test exactly six clocks later and one a clock too
  late for it, and a tag read that follows the first test that sees the header. The large build has the same
  clocks, so the case runs on the small build only.
* ``test_write_as_idle_rises`` holds each trailer on the dump stream and lets a ``PRE`` write be accepted from three
  clocks before to four clocks after the edge that takes the trailer. Writes up to the edge after the trailer are
  refused and later ones accepted.
* ``test_room_frees_at_last_data_beat_but_one`` fills the packet FIFO with W stalled, lets W go and sends a third
  header from two clocks before to three clocks after the edge at which W takes the first packet's last data beat
  but one. The header is dropped before that edge and kept from it on.

Each case takes a few thousand clocks. Other tests still keep away from these clocks where they do not aim at them.
A wait that ends close to its limit is exact only for a dump's first packet from idle, and for other packets the
tests let the frame land long before the limit, or never. The model takes a frame as landed when the specification's
definition holds, and the block may see it later (with few channels at full rate, until a later packet of the beam
is written), so no test disables the block or lets the limit run out while a landed frame may not yet be seen. A
write that needs drained is not tested at the clock drained rises.

A restart between the reader's decision to read a packet and the issue of its tag read is allowed either outcome. The
model allows expired or the state under the new frame state there, as the specification does, and
``vrb_restart.test_restart_with_reads_in_flight`` checks that no such packet could have been valid.

The model's own checks run with pytest (``make test-vrb_model``). They build short port timelines by hand, as a block
that keeps the specification would show them, and check that the model accepts them and that it catches a changed data
beat, a valid packet with a foreign tag, a read before its frame landed, a tag write ahead of its data's response, and a
refusal answered OKAY. The wait cases put a landing response, a landing header and an expiring header at the last
clock that the test where the limit runs out can see, and a clock after it.

Test plan
~~~~~~~~~

Every test below is a test of ``mfb_vrb`` on the small build, except ``vrb_large`` on the large build and
``vrb_system``. The cases chosen under `Second simulator`_ also run on Verilator, for line, branch and cover point
coverage. The cover points (``mfb_vrb_plan_cover``) watch only the controller's ports.

The system test runs a testbench wrapper (``dv/vrb/tb/vrb_system_tb.v``) that feeds the small bank's trigger stream to
the small controller. The bank's own bench drives its traffic and checks its lists and triggers as in ``top_traffic``,
and the controller's bench joins the same clock and checks the dumps. The bank's trigger sink keeps its ready high, and
the wrapper shows it a transfer only when the controller takes one. Its random start is drawn over the bank, as in the
bank's own tests, and the controller starts unknown until its reset. The random start can leave the output of the
bank's reset synchronizer low, and then the bank's synchronized reset never falls in simulation and its flops keep
their random values up to the first clock edge, where the ingest checker sees them. So the test sets the
synchronizer high before the bench's reset falls, and the reset reaches every flop of the bank before any edge, as it
does in silicon.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - case
     - test
     - cover point
   * - one dump over landed frames, every channel valid
     - ``vrb_dump.test_single_dump``
     - packet dumped valid
   * - dispersed windows of pulses at levels 0 to 7 on both beams, the longest cut, random backpressure on the dump
       stream
     - ``vrb_dump.test_dispersed_levels``
     - dump with a cut window, trigger held with the queue full
   * - wide pulse at the deepest level: every frame of the pulse's span, worked out in the test from the pulse alone,
       is in the dump
     - ``vrb_dump.test_wide_pulse_deepest_level``
     - none (the test asserts that every frame of the pulse's span is dumped)
   * - ten queued triggers with backpressure on the dump stream and gaps on both input streams
     - ``vrb_dump.test_dump_backpressure``
     - dump stream held with a packet beat offered
   * - window clamped at sample 0, and a reference sample that wraps to the top of the index range
     - ``vrb_dump.test_window_clamped_at_zero``, ``vrb_states.test_reference_sample_wraps``
     -
   * - trigger too late for a ring of four frames
     - ``vrb_states.test_trigger_too_late_for_the_ring``
     - packet dumped expired
   * - the writer overwrites the ring while the dump stream is stalled in the middle of a dump
     - ``vrb_states.test_overwrite_while_dump_stalled``
     - packet dumped expired
   * - a packet dropped short, and data and tag writes answered SLVERR and DECERR
     - ``vrb_states.test_dropped_packet_reads_missing``, ``test_data_write_error_reads_missing``,
       ``test_tag_write_error``
     - packet dumped missing, write error response
   * - a frame that is not yet written, with the stream running, then a dump that goes ahead (the wait limit counts
       from the start of the wait)
     - ``vrb_states.test_frame_not_yet_written``, ``test_wait_limit_runs_out_once``, ``test_beam_without_packets``
     - packet dumped not written
   * - disable while a dump waits, with another queued: every wait ends at once as not written, both dumps are
       sent, and a trigger after the disable is dropped
     - ``vrb_states.test_disable_ends_waits``
     - packet dumped not written
   * - frames on both sides of 2^32 and sample indices past 2^63, with the newest frame seven and eight frames above
       the dumped ones in a ring of eight
     - ``vrb_states.test_frames_across_32_bits``, ``test_frames_near_the_top_of_the_index``
     - packet dumped expired
   * - a frame that lands during its wait
     - ``vrb_states.test_frame_lands_during_wait``
     - none (the test asserts that every packet is valid)
   * - SLVERR on a data read and DECERR on a tag read
     - ``vrb_states.test_read_errors``
     - packet dumped with a read error, read error response
   * - restart to a lower index with a dropped packet, whose slot holds the old frame of the same index
     - ``vrb_restart.test_restart_with_dropped_packet``
     - header with the restart flag taken, packet dumped missing
   * - restart to a lower index while reads of the dump are in flight, never valid
     - ``vrb_restart.test_restart_with_reads_in_flight``
     - header with the restart flag taken, packet dumped expired
   * - disable, new epoch and enable, a slot left from the old epoch
     - ``vrb_restart.test_new_epoch_after_reenable``
     - packet dumped missing
   * - register reset values, access rules, strobes, the delay table's index and sign
     - ``vrb_regs.test_reset_values``, ``test_access_rules``
     - SLVERR for a write to an unmapped address, to a read-only register, and of an out-of-range F or
       DELAY_INDEX
   * - writes refused while draining, accepted once drained
     - ``vrb_regs.test_writes_refused_while_draining``
     - SLVERR for a write that needs idle, that needs drained, and for setting the enable before drained
   * - a ``PRE`` write and a trigger at thirteen offsets around each other while idle, one of them on the same edge,
       where the write is accepted and the dump uses it
     - ``vrb_regs.test_write_meets_trigger``
     -
   * - counter clear, write-one-to-clear status and the interrupt line
     - ``vrb_regs.test_counters_and_interrupt``
     - irq rises
   * - every framing error
     - ``vrb_input.test_framing_errors``
     - none (the test asserts the framing count)
   * - late packets and gaps
     - ``vrb_input.test_late_packets_and_gaps``
     - none (the test asserts the late and gap counts)
   * - full packet FIFO, with ``tready`` held high
     - ``vrb_input.test_full_packet_fifo``
     - none (the test asserts the room count)
   * - a packet dropped for room while the previous frame's last tag write is held by the memory, with a trigger for
       that frame: it waits for the tag and dumps every channel valid
     - ``vrb_input.test_room_drop_with_tag_outstanding``
     - none (the test asserts the room count and that nothing was dumped before the tag)
   * - full trigger queue, ``tready`` low and no trigger lost
     - ``vrb_input.test_full_trigger_queue``
     - trigger held with the queue full
   * - triggers outside the build, malformed and while disabled, and packets while disabled
     - ``vrb_input.test_trigger_drops``, ``test_packets_while_disabled``
     - none (the tests assert the drop counts)
   * - reset in mid-traffic with a dump under way and a write burst and a read burst open at the memory ports,
       reset in the middle of a packet after one, two and three whole packets, and an access on every port at the
       first clock after reset
     - ``vrb_reset.test_reset_in_mid_traffic``, ``test_resets_after_each_packet_count``,
       ``test_access_at_first_clock_after_reset``
     - reset with a write and a read outstanding
   * - full-rate input with 100 cycles of write-response latency, and the packet FIFO's least free room there
     - ``vrb_rate.test_input_rate``, ``vrb_large.test_large_rates``
     -
   * - a wait whose frame lands at the test where the limit runs out, a clock before and after it
     - ``vrb_corner.test_wait_ends_at_its_limit``
     - packet dumped not written
   * - the same with the landing completed by a header instead of a response
     - ``vrb_corner.test_wait_sees_a_landing_header``
     - packet dumped not written
   * - a write that needs idle, accepted from three clocks before to four after the last trailer
     - ``vrb_corner.test_write_as_idle_rises``
     - SLVERR for a write that needs idle
   * - a header from two clocks before to three after the edge that frees a place in the full packet FIFO
     - ``vrb_corner.test_room_frees_at_last_data_beat_but_one``
     - none (the test asserts the drop or the write of each header)
   * - random traffic on both beams with short and late packets, rare error responses on writes and reads,
       backpressure, and triggers for old, landed, open and coming frames
     - ``vrb_random.test_random_seed101``, ``test_random_seed102``
     - every packet state
   * - every trigger of the small bank, from pulses over every series for three periods, gives one dump with the
       windows of the controller's model
     - ``vrb_system.test_bank_triggers_give_dumps``
     -
   * - a whole large-build dump at 100 cycles of read latency
     - ``vrb_large.test_large_rates``
     -

Rates
~~~~~

The two rate budgets of the specification are printed by the tests that measure them.

.. list-table::
   :header-rows: 1

   * - budget
     - specification
     - measured
     - target
   * - input rate, small build
     - one beat a clock with no drop, 100 cycles of write-response latency
     - 3,840 beats in 3,840 clocks, none dropped, ``tready`` never low
     - ``make test-vrb_rate``
   * - input rate, large build
     - one beat a clock with no drop, 100 cycles of write-response latency
     - 17,425 beats in 17,425 clocks, none dropped, ``tready`` never low
     - ``make test-vrb_large``
   * - dump rate, large build
     - at least 0.90 R beats a clock with 100 cycles of read latency
     - 0.957 (17,408 R beats of a 1,024-packet dump in 18,187 clocks, from the first read request to the last beat)
     - ``make test-vrb_large``

The dump rate is counted from the first read request, so it includes the 100 clocks before the first beat comes back.

The rate tests also print the packet FIFO's least free room, read from the input unit's place flags through the
hierarchy because the ports do not show it. In both builds every header at full rate found one of the two places
free, but only because that place had been freed at the very edge that accepted the header. So the writer's
registered data address leaves no clock of margin at full rate.

Proofs
~~~~~~

SymbiYosys checks the controller's units on the small build or on reduced sizes of their own (``make formal-vrb``
runs the thirteen jobs). Each property is also a concurrent assertion in the unit's bound checker, which runs in every
simulation. The design notes give each harness's assumptions.

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - job
     - property
     - kind
   * - ``mfb_vrb_trig_order``
     - every queued trigger gives exactly one start item, in queue order, and no dropped trigger gives one
     - k-induction over 12 steps, unbounded
   * - ``mfb_vrb_trig_items``
     - each start item is followed by one item per channel with only the last one marked, and the unit makes progress
     - PDR, unbounded
   * - ``mfb_vrb_rd_items``
     - every start item taken by the reader gives one header item and then one trailer item, in order, the trailer
       only after the dump's last channel item, and nothing else outside a dump
     - bounded, 22 steps on reduced sizes, two to six minutes with the machine's load
   * - ``mfb_vrb_dump_frame``
     - every start item gives one header pair and every end item one trailer on the dump stream, in a well-formed dump
     - PDR, unbounded
   * - ``mfb_vrb_rd_reuse``
     - no packet is reported valid when its slot was written between its tag read and its last data beat
     - bounded, 20 steps on reduced sizes
   * - ``mfb_vrb_wr_ring``
     - every write stays inside its beam's ring
     - k-induction over 8 steps, unbounded
   * - ``mfb_vrb_wr_tag_induct``
     - no tag is offered before its data burst's OKAY, with four packets in flight
     - k-induction over 6 steps with lemmas, unbounded, half a minute
   * - ``mfb_vrb_wr_tag``
     - the same on the small build's 64 packets in flight
     - bounded, 19 clocks from reset, two to eight minutes with the machine's load
   * - ``mfb_vrb_regs_count``
     - every counter steps by its events, saturates and clears
     - one clock from a free state, which covers every value
   * - ``mfb_vrb_trig_cover``, ``mfb_vrb_rd_items_cover``, ``mfb_vrb_rd_reuse_cover``, ``mfb_vrb_dump_cover``
     - the assumptions of the jobs above leave the properties' cases reachable
     - cover

Together, ``mfb_vrb_trig_order``, ``mfb_vrb_rd_items`` and ``mfb_vrb_dump_frame`` give "every accepted trigger gives
exactly one dump", the reader's part only within its bound. A fault planted in the reader on a copy of the RTL (a
trailer after every channel) gave a counterexample in its harness and failed its checker in simulation.

Coverage
~~~~~~~~

The controller's cases on the present Verilator list, with its unit tests, hit 356 of the 361 line points (98.6%) and
825 of the 838 branch points (98.4%) of the ``mfb_vrb_*`` files, both builds together (``make coverage``). They hit
every cover point of ``mfb_vrb_plan_cover``. The reset with a write and a read burst outstanding is hit by
``vrb_reset.test_reset_in_mid_traffic``, which waits at the memory ports for both bursts before its reset.
``rtl/mfb_vrb.v`` only connects the units and has no points.
