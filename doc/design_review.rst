Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and
the plan. They worked concrete cases through it and reported only faults they could show with a failing case. A
second reading of the plan later added the cases marked R2, the review of the serial merge fold and the member
records for carried clusters added those marked R3, and the reviews of the tau estimate those marked T. The table keeps each case, its severity, the fix now in
the design, and the test or run that covers it. Test names are written as ``<make test>.<cocotb test>``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - One active series. The next header arrives about 500 clocks before the block ends, and the read-after-write check only looked at issued writebacks, so the fetch read the record of two blocks back and every block was a gap.
     - high
     - Banks retire on the series' end marker once each unit's work is done. A fetch waits while its series is active, in the pipeline, retiring, queued or unacknowledged.
     - ``top_traffic.test_single_series``, ``unit_ctx.test_single_series_blocks``, ``unit_ctx.test_next_header_during_load``, ``unit_ctx.test_late_write_response``; proof ``dv/formal/mfb_ctx_raw.sby``
   * - 2
     - A gap decided downstream of the filters. New samples were filtered against the old history, and a pending peak on the old block's last sample was stamped from the new header.
     - high
     - The verdict is made when the record is loaded and travels with the series' first slot, so norm, fir and peak clear at the bank flip.
     - ``review_datapath.test_review_gap_after_rising_pulse``, ``top_traffic.test_sample_index_gap``
   * - 3
     - Reset with AXI transactions outstanding. Late read data, a late write response or a torn write burst corrupted later records.
     - high
     - The block's reset is the ARESETn of every bus. A record holds its series number and a sequence number in its first and last beats, and a mismatch makes it absent.
     - ``top_reset.test_reset_during_context_write``, ``top_reset.test_reset_during_context_read``, ``top_reset.test_reset_during_ring_write``, ``top_context.test_bad_records``, ``unit_ctx.test_absent_records``
   * - 4
     - A lost TLAST made the ingest discard the next block's header and samples.
     - medium
     - A header beat always ends the current block. Only data beats are discarded.
     - ``top_framing.test_lost_tlast``, ``test_short_block_by_tlast``, ``test_short_block_by_header``, ``test_long_block_and_stray_beats``, ``top_order.test_out_of_range_header``
   * - 5
     - A full candidate FIFO dropped a candidate between two trials and split one event into two clusters.
     - high
     - Nothing is dropped before clustering. The scheduler issues a slot only while the FIFO has room for every event in flight.
     - ``top_corner.test_candidate_storm``, ``top_storm.test_dense_storm_merges``, ``test_dense_storm_full_table``, ``unit_clus.test_dense``
   * - 6
     - The end-of-trial sweep closed a cluster whose deep-level members only arrive in the next block set, so one pulse was reported twice.
     - high
     - The carry test is applied in the sweep too, and a full carry store closes the entry and counts it.
     - ``review_cluster.test_review_straddle_deepest_level``, ``top_corner.test_straddle_deepest_level``
   * - 7
     - The deepest level's statistics finish after the next series has started, so the writeback carried old statistics or the results landed in the wrong bank.
     - high
     - The normalizer retires its bank only after its last sorts and reciprocal, and the writeback waits for every unit.
     - ``top_random.test_random_pulses_seed21``, ``top_random.test_random_pulses_seed22``, ``unit_ctx.test_two_series_late_retire``
   * - 8
     - A seed block clipped against absent statistics and left sigma at zero for ever.
     - medium
     - A seed block skips clipping and stores its raw estimates, and sigma is floored.
     - ``top_corner.test_constant_input``, ``unit_norm.test_seed_and_floor``
   * - 9
     - A peak on a block's last sample confirmed after a bank swap used the new bank's threshold and group delay.
     - medium
     - The look-back keeps the pending verdict and group delay.
     - ``review_datapath.test_review_swap_last_sample_peak``
   * - 10
     - The time fraction fitted to the best-of-all values was pulled by broader templates at the neighbouring samples.
     - high
     - The parabola uses the winning template's own outputs, and scattered templates get a centring group delay.
     - ``top_measure.test_time_and_snr_accuracy`` (printed pass rate)
   * - 11
     - A truncating divide biased the fraction toward the whole sample.
     - medium
     - A guard bit and rounding to the nearest sixteenth (and eighth for tau).
     - ``unit_peak.test_fraction_rounding``; proof ``dv/formal/mfb_peak_div.sby``
   * - 12
     - The flop-or-RAM rule contradicted the arrays that must be read in parallel.
     - low
     - Arrays read in parallel stay in flops. Arrays read one word a clock over 4,096 bits use the RAM wrapper.
     - ``make synth`` in both builds: the table of flop arrays and RAM macros in ``doc/synthesis.rst``
   * - R2-1
     - A baseline step of a few level sigmas clipped all 32 strided samples to one limit, so the MAD was zero, sigma decayed to the floor and the level produced false candidates.
     - high
     - When more than 16 samples would clip on one side, the block's median and MAD use the unclipped values.
     - ``review_datapath.test_review_baseline_step``, ``unit_norm.test_outliers_and_steps``
   * - R2-2
     - The zero padding of a short block became large positive normalized samples on a negative baseline and looked like a pulse. The zeros also entered the statistics.
     - high
     - Padding samples are marked, every level sample that contains one is normalized to zero, and a short block keeps its statistics.
     - ``review_datapath.test_review_short_negative_baseline``
   * - R2-3
     - One missing series-block (trial 501 after 499) closed the block set, so the rest of the beam started a new set, carried clusters closed early and one pulse was reported twice.
     - medium
     - A forward jump within the same beam and block period keeps the set open and counts the missing trials.
     - ``review_cluster.test_review_missing_trial_with_carry``
   * - R2-4
     - A cluster extended in every block, such as steady interference, was carried for ever and never reported.
     - medium
     - An entry is carried at most once. A carried entry that would be carried again is closed, flagged and counted.
     - ``review_cluster.test_review_repeating_interference``, ``unit_clus.test_carry_once``
   * - R2-5
     - The bounding box of a carried cluster absorbed unrelated pulses near it in trial and time that no member was near.
     - medium
     - A carried entry has no box. Near members are recorded per trial with their time, carried with the entry, and delivered into a shared three-trial extent window as the next set advances, so a candidate links a carried entry only within one trial and the link length of a recorded member. A full member record closes the entry forced and counts it in ``CNT_CARRY_FULL``.
     - ``review_cluster.test_review_box_absorbs_unrelated_pulse``, ``review_cluster.test_review_box_keeps_close_clusters_apart``, ``unit_clus.test_carried_unrelated_pulse``, ``unit_clus.test_drift_between_carried``, ``unit_clus.test_record_full``
   * - R2-6
     - Carried clusters were stranded when the stream stopped or the block was disabled, and reappeared in the next observation.
     - medium
     - After disable and drain the clustering is flushed. The open set closes without carrying, and every carried entry is reported in a flush list before idle rises.
     - ``review_cluster.test_review_disable_with_carry``, ``unit_clus.test_flush``
   * - T-1
     - An unscattered pulse above about S/N 12. The scattered templates answer it with a second maximum about 13 level samples after the unscattered peak, which became a peak of its own in the same cluster, and the tau holder's class order let it report a scattered tau for every such pulse.
     - high
     - The peak detector shadows a scattered peak that follows a brighter unscattered peak on its level by at most ``taps/2`` level samples. Letting the best member decide whether a pulse is scattered was measured in the model and not taken, because it loses most scattered pulses at levels 0 and 1. A finer level still reports a small tau for many bright unscattered pulses, which is listed as a known issue.
     - ``model.test_shadowed_second_maximum``, ``model.test_shadow_carries_across_blocks_and_restarts``, ``unit_peak.test_fraction_rounding``; the share reported with tau 0 is printed by ``top_measure.test_time_and_snr_accuracy`` and ``model.test_tau_study``
   * - T-2
     - The small build has one scattered state, so no tau estimate is bounded by the grid, and a finer level's estimate, an octave short, wins on S/N.
     - medium
     - Not fixed. The tau target is measured on the large build, and the small build's figure is listed as a known issue.
     - ``model.test_tau_study[small]`` (a known failure)
   * - T-3
     - The tau target reads "S/N 15 or more", but it was shown only over S/N 15 to 50. Across S/N bands the holder chose the injected tau for 87.5% of the large build's scattered pulses at S/N 15 to 20 and 72.2% at S/N 256 to 400, above the normalizer's 128-sigma saturation, where the filter outputs flatten.
     - high
     - Not fixed in the RTL. A per-level tau ladder was studied in the reference model and reviewed in its turn. It met the target from S/N 20 up to saturation in both builds, not at S/N 15 to 20 or above saturation, and it needs more storage per cluster entry than the holder, so it was not built.
     - a study script outside the repository; the README lists the miss
   * - R3-1
     - A bright pulse at the two deepest levels of 257 trials (large build) gave 514 members within reach. With one record per member the 512 records were used up, the cluster closed forced and its next-block members opened a second cluster, and every later cluster of the set that reached the deep levels was forced the same way.
     - high
     - One log word per entry and trial, holding the extent of its recorded members, and one word per trial of a beam (1,024 in the large build, 256 in the small one). An entry that still misses a word closes forced and is counted, as any overflow must be. Keeping it carried with a box would bring back R2-5 for that entry.
     - ``unit_clus.test_record_full``, ``unit_clus_large.test_record_full``
   * - R3-2
     - A member was recorded only within its own level's horizon, yet a candidate links through the entry's whole level range. A level l+2 candidate of the next block, which reaches twice as far back, missed level-l members that exact friends-of-friends links, and the pulse was reported twice.
     - medium
     - Every candidate is recorded within the reach of the deepest level. The entry's carry test is unchanged, and the specification states that both tests assume no group delay above taps - 1 level samples.
     - ``unit_clus.test_deep_candidate_links_shallow_member``
   * - R3-3
     - After a fold the freed entries were thought to stay matchable, so the next candidate could fold one again or find the table full.
     - none
     - No change. The forwarding masks every entry of the pending linked set out of the next match, and the freed indices are free in the first match after the write.
     - ``unit_clus.test_fold_then_open_full_table``
   * - R3-4
     - The trace region was thought to have no length, so delivery would read stale or uninitialized words.
     - none
     - No change in the design. Each beam's word count is kept in flops, reset to zero, written at the copy and zero after a set that carried nothing, and delivery stops at it. The design notes now say so.
     - ``unit_clus.test_random``, ``unit_clus.test_reset_mid_traffic``
   * - R3-5
     - The stated rate of one candidate per two clocks was not a bound: early closes in a full table and folds of entries from earlier trials cost more, and the figure left no margin against the peak detector.
     - low
     - The specification states the fold cost counted from the set's opening, the early-close cost, and that a storm slows the datapath through the FIFO credit.
     - ``unit_clus.test_dense``, ``unit_clus.test_fold_storm``, ``top_corner.test_candidate_storm``, ``top_storm.test_dense_storm_merges``, ``test_dense_storm_full_table`` (printed rates)

Voltage ring-buffer controller
------------------------------

The plan of the ring-buffer controller was reviewed against the requirements by one reviewer who had no part in it,
across ordinary operation, limits and mode changes, and budgets, before any of its design work. The plan carried
each fix below before the specification (``doc/vrb_interface.rst``) was written. The reviewer also worked through and
found sound the read rules within one generation, late packets against the two open frames, a data write error
leaving an old tag, gaps, in-order write responses for the landed frame, the input rate, the dump rate and the window
arithmetic at one channel a clock.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - V1
     - The window was extended only after the time of arrival, which is the pulse's centre. A level-5 trigger with RATIO 8, PRE and POST 32 lost 96 voltage samples of the pulse's leading half in every channel.
     - high
     - The window is centred, from ``tc - floor(W/2) - PRE`` to ``tc + floor(W/2) + POST``, with W the pulse's width in voltage samples.
     - ``vrb_dump.test_wide_pulse_deepest_level``, ``unit_vrb_trig.test_random_windows``
   * - V2
     - A restart to a lower index. A slot still holding the frame 4 of before the restart, with a matching tag, was reported valid when the new frame 4 of that channel was dropped, and a read in flight across the restart mixed old and new data.
     - high
     - The tag carries a generation (the epoch and the beam's restart count), and the recheck also expires a read whose beam restarted after its decision.
     - ``vrb_restart.test_restart_with_dropped_packet``, ``vrb_restart.test_restart_with_reads_in_flight``, ``make model`` (``mfb_vrb_read``)
   * - V3
     - The wait limit counted clocks without the newest frame moving, so with a live stream a wait for a frame far above the newest lasted minutes and the trigger queue filled.
     - high
     - The wait limit counts from the start of the dump's first wait, and once it has run out no other packet of the dump waits.
     - ``vrb_states.test_frame_not_yet_written``, ``vrb_states.test_wait_limit_runs_out_once``
   * - V4
     - The delay table could be rewritten while disabled with triggers still queued, so the queued dumps used a mix of old and new delays with no flag.
     - medium
     - The delay table and the window registers accept writes only while the block is idle, and the ring settings only while it is drained.
     - ``vrb_regs.test_writes_refused_while_draining``, ``vrb_regs.test_write_meets_trigger``
   * - V5
     - The ordering model's ring of two frames expired every frame as it landed, so it never issued a read and its safety check held vacuously.
     - medium
     - The model has a ring of four frames and a restart, and cover checks fail the run unless a valid packet, a valid packet after the restart and an expiry at the recheck all occur.
     - ``make model`` (``mfb_vrb_read``, ``doc/vrb_model.rst``)

Cross-beam coincidence
----------------------

The plan of the coincidence stage was reviewed against the requirements by one reviewer who had no part in it, across
ordinary operation, limits and mode changes, and budgets, before the specification's coincidence section was written.
The reviewer also worked through and found sound the record store's size (lists wait under two block periods even with
a period of skew between beams), key retention over the set-index window in ordinary traffic, a compare pass of at most
512 keys per list, the spare bits for the mask and flag in the candidate record and for the counts in the list header,
the ring room check on the count after removal, a stopped beam causing no hang, a pending bank swap still clearing,
and the idle-only registers with the mode off as a pass-through.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - C1
     - Beams sent in order 0 to 7. A list waited for every other beam's list of the next period, which closes most of a block period later, so every list reached the ring one to two block periods after its set closed, and triggers that waited for the judgement missed 4,096 clocks.
     - high
     - A list is judged once every other active beam has delivered a list whose set index is at least its own. A partner that the clustering carries into a later list flags only the later record, and the specification says so. Triggers never wait for a judgement.
     - ``top_coin.test_interference_flagged`` (list latency printed against the block period), ``top_coin.test_carried_partner``, ``top_coin_large.test_large_coincidence_flag``
   * - C2
     - Triggers that left with their list in arrival order waited behind older lists for up to a whole beam's block set after their own rule held.
     - high
     - Triggers leave from the arriving list when its compare pass ends. An optional causal veto withholds a trigger whose record already coincides with ``COIN_BEAMS`` beams among the lists that arrived earlier.
     - ``top_coin.test_trigger_veto``; trigger latency printed against 4,096 clocks in every ``top_coin`` and ``top_coin_large`` case
   * - C3
     - A stopped active beam kept keys alive for many periods, keys and latest indices survived idle into a new run, and a short time key matched a new pulse in one beam modulo its range, so a real pulse was flagged and dropped and lists were judged early without the partial flag.
     - high
     - Records coincide only when their lists' set indices are within one block length. Keys expire by that window, and idle clears the key store and the latest indices.
     - ``top_coin.test_key_older_than_window``, ``top_coin.test_new_run_after_idle``, ``top_coin.test_stopped_beam``
   * - C4
     - A list that carried a cluster coinciding with an older waiting list set its beam's latest index at its header, so the older list was judged and left before the pass ORed the beam into its record's mask. An interference record was written unflagged and not marked partial.
     - high
     - A beam's latest index is set only after its list's compare pass has written back every key, and judgement is checked only between passes.
     - ``top_coin.test_carried_partner``; the unit checker's judgement property in simulation and its formal job
   * - C5
     - A full record store and a ring write channel stalled for 5,000 clocks held the arriving list in top-K, so its triggers left more than 4,096 clocks after its set closed.
     - high
     - The arriving list is taken into the compare registers whatever the store's room, and its triggers leave from there. Only its move into the store waits.
     - ``top_coin.test_stopped_beam`` (ring write channel stalled for 5,000 clocks, trigger latency printed against 4,096)

FDMT front end
--------------

The plan of the FDMT front end was reviewed against the requirements by one reviewer who had no part in it, across
ordinary operation, limits and mode changes, and budgets, and the plan carried each fix below before the specification's
FDMT section was written. The reviewer also recomputed and found sound the 3,072 clocks per beam spectrum, about 2,550
initialization rows per beam spectrum at the widest band, 1,090 to 1,120 rows after the on-chip levels, about 9% of the
memory port, about 8 Mbit of on-chip RAM, a first output about 1.7 block periods after a block's last spectrum, and 1.4
to 2 block periods of ring slack.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - F1
     - Spectrum kT + 2,047 of beam 2 was lost and the stream went on at kT + 2,100. The last tile of block k held 7 of its 8 spectra and was never written, yet once tiles of the new run had their responses the newest written tile passed kT + 2,046, so block k was sent with trials 1,017 to 1,023 reading ring positions four periods old. Counting tile slots by arrival would also have shifted every later sample after a gap that is not a multiple of 8.
     - high
     - The tile slot is the index mod 8. A restart, an overflow restart or a disable flushes the beam's open tile with WSTRB on the received slots only, and the first tile after a restart writes only its received slots too. The written-through index covers every admitted index since the beam's last restart and is reset by it. A restart drops every open block set whose span ends after the previous index, and a restart to a lower index drops all of them.
     - ``fdmt_restart.test_gap_leaves_partial_tile`` (a gap of 29 that leaves block 0's last tile partial), ``fdmt_restart.test_restart_to_lower_index``, each compared sample for sample with the model
   * - F2
     - Eight beams' spectra of one index arrived back to back (1,032 beats) at the widest band, where the tree needs about 2,550 clocks per beam spectrum. About 7,800 channels were left unconsumed while TREADY could not fall, so data was lost in steady state.
     - high
     - An input FIFO behind the RAM wrapper holds a whole spectrum of every beam and one more, for a spectrum that the next index's header ends. The specification states the burst it absorbs, and an overflow is counted and restarts the beams whose spectra it lost.
     - ``fdmt_traffic.test_full_rate`` (TREADY never low, nothing lost, figures printed), ``fdmt_errors.test_input_overflow``
   * - F3
     - At the widest band the bottom sub-band's last row was fetched as T + 64 samples from kT + 1,000, reaching kT + 2,087, past the readiness point kT + 2,046, so samples were read before their writes. At a band ratio of 0.99 the offset moves about 63 samples within one row, and a window needs 137 beats, more than the 136 planned.
     - high
     - A block is ready only when the written-through index reaches the last spectrum of its span, and no fetch reads past the beat that holds it. A window runs from its row's first offset to its last offset plus T. The caches hold 144 beats, sized over every band the specification supports, and the enable refuses a plan whose windows do not fit.
     - proof ``dv/formal/mfb_fdmt_sum_raw.sby`` (read after write over the window ends); ``fdmt_memory.test_long_write_latency`` (narrowest band), ``fdmt_traffic.test_pulses_widest_band``, ``fdmt_traffic.test_pulses_narrowest_band``, with the testbench's memory flagging any read of a beat whose write has no response
   * - F4
     - A mask swap at spectrum kT. In block k - 1 every trial from 1 on took its bottom sub-bands from spectra with the new mask and its top sub-bands from the old one, a baseline step that moves with trial and looks like a dispersed edge. A pending swap could also take effect on a half-written mask.
     - medium
     - The swap takes effect at the next multiple of T above the newest admitted index, and block k - 1 of every beam is not sent and is counted. Mask writes return SLVERR while a swap is pending, which a status bit shows.
     - ``fdmt_swap.test_mask_swap_under_traffic`` (block k - 1 absent and counted, the rest equal to the model), ``fdmt_swap.test_mask_write_while_pending``
   * - F5
     - The bank held TREADY low and software cleared the enable. With the input discarded the ring stopped moving, so the overtaking drop could never end the stalled block set, idle never rose, and the idle-only registers stayed refused until reset.
     - medium
     - A disable cuts the block set after its last begun block and drops the rest, counted. Idle needs no open block and no memory traffic, and the specification states that a bank that never takes the begun blocks holds idle low.
     - ``fdmt_disable.test_disable_bank_stalled`` (idle rises once the open block is taken, the rest counted), ``fdmt_disable.test_set_count_and_disable_cut_point`` (the cut point)

Saturation flag and tau study
-----------------------------

The saturation flag and the tau study in the reference model were reviewed by one reviewer who had no part in them,
who reran the study's stimulus with the arrival moved and the bank's coefficients changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - S1
     - The bank fit, the level fit and the peak fit placed their windows at the true arrival, which the bank never has. Moved by a quarter of a level sample, the bank fit's share at S/N 15 to 20 in the large build fell from 130 to 88 of 144 scattered pulses, so its columns were no bound and the sentences that the information is in the outputs did not follow.
     - medium
     - Every fit searches the arrival within one level sample of the truth, as the ideal filter does. The design notes give the figures that the tests now print, and the bank fit is no longer called a bound.
     - ``model.test_tau_bounds``, ``model.test_fit_bound``, ``model.test_tau_estimators``; ``make tau-study``
   * - S2
     - The saturation edge table said a bright pulse saturates first one level above its own. A scattered pulse reaches a rail 1 + log2(tau) levels above it, so a noise-free tau-2 pulse at level 2 of the small build at S/N 140 was expected to be flagged and was not (edge 155.9).
     - low
     - The specification gives the edge per template and level, and the rule for the level that reaches the rail.
     - ``model.test_saturation_edges``
   * - S3
     - The specification said no template saturates below S/N 128, but the tau study scored flagged clusters in the band S/N 50 to 128 (injected S/N 118 to 128) in both builds. A noise-free template-0 pulse reports 125.3 at its edge, and the normalizer's sigma error moves the edge further.
     - low
     - The edge is given in reported S/N too. Flagged clusters are left out of the tau study's counts, and the study prints how many there were.
     - ``model.test_saturation_edges``, ``model.test_tau_study``
   * - S4
     - A bank with every coefficient ``0x7FF`` and a plateau of 100 sigma clamps the filter output at 524,287 (818,800 unclamped) with no sample at a rail, so the candidate's S/N is wrong and it is not flagged.
     - low
     - Not fixed in the RTL. The specification requires the sum of squared coefficients of every template to be at most ``2^30 / taps`` for the flag to be complete.
     - reasoned from the filter's arithmetic (``filter_level`` in the model)
   * - S5
     - The tau holder's class-first order lets a scattered member override an unscattered best member at any S/N and level distance. An unscattered level-4 pulse at S/N 38.8 was reported with template 0 at level 5 but tau 8 raw samples from a member three levels finer.
     - medium
     - Not fixed in this release, because changing the order changes the RTL and its tests. The design notes say so, and the holder's misses stay in the known failures.
     - ``model.test_tau_study`` (a known failure, the share reported unscattered is printed)
