FDMT front end design
=====================

The front end is a pipeline of five units with the registers beside them. ``mfb_fdmt_in`` frames the spectra, keeps
each beam's continuity, applies the mask and holds whole spectra in its FIFO until stage 1 takes them one channel a
clock. ``mfb_fdmt_tree`` computes the initialization rows and the K merge levels, one row a clock per engine, and
hands the level-K rows of each spectrum to ``mfb_fdmt_turn``, which gathers eight spectra per beam into tiles, writes
them to the row rings in memory and tracks each beam's written-through index. ``mfb_fdmt_sum`` decides which block
sets are ready, fetches the row windows into its sub-band caches, and sums one output sample a clock, which
``mfb_fdmt_out`` frames in the bank's input format. ``mfb_fdmt_regs`` holds the registers, the plan and mask windows
and the counters, and ``mfb_fdmt`` connects the units, shares the AXI master between the turn unit's writes and the
sum unit's reads, and holds the reset synchronizer. The RAM wrappers (``mfb_ram_sp``, ``mfb_ram_1r1w``) and the
reset synchronizer (``mfb_rst_sync``) are the bank's.

::

   s_axis_spec ─> in ─ channels ─> tree ─ rows ─> turn ─> m_axi aw/w/b
                   │                               │
                   └─ new spectra ─┐   written-through, restarts, lost tiles
                                   ▼               ▼
                                  sum <──────────────── m_axi ar/r
                                   │
                                   └─ samples ─> out ─> m_axis (the bank's s_axis)

   s_axil <─> regs ── configuration, plan and mask ports, counter events, status, irq

Units
-----

================= ===========================================================================================
unit              job
================= ===========================================================================================
``mfb_fdmt_in``   framing, admission, per-beam continuity and restarts, mask banks and swap, fill, input FIFO
``mfb_fdmt_tree`` initialization rows with a per-beam history, K merge engines with current-spectrum buffers and
                  per-beam delay rings
``mfb_fdmt_turn`` tile buffer of eight spectra per beam, beat writes and flushes, in-order responses,
                  written-through index and lost tiles per beam
``mfb_fdmt_sum``  block-set readiness and drops, scheduling, row map, window fetches with the ring guard,
                  sub-band caches, adder tree, scaling and saturation
``mfb_fdmt_out``  header and data beats in the bank's format, first-block flag, backpressure
``mfb_fdmt_regs`` AXI4-Lite registers, plan and mask windows, enable check, counters, interrupt
``mfb_fdmt``      top: the units, the master's channel sharing, the reset synchronizer
================= ===========================================================================================

Interfaces between units
------------------------

A valid and ready pair moves one item in the clock in which both are high, and a valid never falls before its item
is taken. Event signals (``_valid`` without a ready) are one-clock pulses that the receiver must take. The
descriptor signals belong to the channel they are listed with. Indices are 64 bits, beams ``FDMT_BEAM_W`` bits.

Every output of ``mfb_fdmt_tree`` and ``mfb_fdmt_turn`` that is not a constant comes straight from a flop. In the large
build their RAM macros make the clock tree deep, with several hundred picoseconds of latency at the flops, and a unit
laid out alone has only what is left of the 868 ps output budget for the logic after the flop. Where a port is a decode
of the unit's state (a queue word picked by the read pointer, a valid or ready from counts, an idle bit), the flop holds
that decode of the next state, so the port shows the decoded value in the same clock. A queue keeps its head word in
such a register, loaded from the entry at the next read pointer, and a word pushed into that entry in the same clock is
passed straight through. For example, when the turn unit's W queue holds one beat and WREADY takes it in the clock in
which the next beat is pushed, the register loads the pushed beat, and WDATA shows it in the next clock. A merge level
of the tree registers the descriptor (beam, index, restart) of the half that will head its output queue. The halves are
read out in turn, so the head passes to the other half as a spectrum's last row leaves.

Channels from ``mfb_fdmt_in`` to ``mfb_fdmt_tree``, one channel value a clock in channel order:

======================= ========= ===================================================================================
signal                  width     meaning
======================= ========= ===================================================================================
``in_ch_valid``         1         a channel value is offered
``in_ch_ready``         1         driven by the tree: the value is taken
``in_ch_value``         8         the channel value after mask and fill
``in_ch_first``         1         channel 0 of a spectrum
``in_ch_last``          1         channel N\ :sub:`f` - 1 of a spectrum
``in_spec_beam``        beam      the spectrum's beam, valid with ``in_ch_first``
``in_spec_index``       64        the spectrum's index, valid with ``in_ch_first``
``in_spec_restart``     1         the beam restarts at this spectrum, valid with ``in_ch_first``
======================= ========= ===================================================================================

Admission events from ``mfb_fdmt_in`` to ``mfb_fdmt_turn`` and ``mfb_fdmt_sum``, one per admitted spectrum in the
clock of its admission, so that the ring guard and the swap boundary see the newest index before stage 1 has run:

======================= ========= ===================================================================================
signal                  width     meaning
======================= ========= ===================================================================================
``in_new_valid``        1         a spectrum was admitted
``in_new_beam``         beam      its beam
``in_new_index``        64        its index, the beam's newest admitted index from now on
``in_new_restart``      1         the beam restarts at it
======================= ========= ===================================================================================

Rows from ``mfb_fdmt_tree`` to ``mfb_fdmt_turn``, the level-K rows of one spectrum after the other, sub-band s
ascending and row j ascending within it, so the n-th row of a spectrum is row n of the beam's store:

======================= ========= ===================================================================================
signal                  width     meaning
======================= ========= ===================================================================================
``tree_row_valid``      1         a row value is offered
``tree_row_ready``      1         driven by the turn unit: the value is taken
``tree_row_value``      16        the row value at the spectrum's index
``tree_row_first``      1         the spectrum's first row
``tree_row_last``       1         the spectrum's last row
``tree_spec_beam``      beam      the spectrum's beam, valid with ``tree_row_first``
``tree_spec_index``     64        the spectrum's index, valid with ``tree_row_first``
``tree_spec_restart``   1         the beam restarts at this spectrum, valid with ``tree_row_first``
======================= ========= ===================================================================================

Memory state from ``mfb_fdmt_turn`` to ``mfb_fdmt_sum``, as events:

========================= ========= =================================================================================
signal                    width     meaning
========================= ========= =================================================================================
``turn_wt_valid``         1         a beam's written-through index moved
``turn_wt_beam``          beam      the beam
``turn_wt_index``         64        the new written-through index
``turn_restart_valid``    1         a beam restarted, and its written-through index is none from now on
``turn_restart_beam``     beam      the beam
``turn_restart_index``    64        the restart index r
``turn_restart_lower``    1         r is at or below the beam's previous admitted index
``turn_lost_valid``       1         a write of the beam failed
``turn_lost_beam``        beam      the beam
``turn_lost_first``       64        the failed tile's first index, 8n
``turn_lost_last``        64        the failed tile's last index, 8n + 7
========================= ========= =================================================================================

A write response and the restart of the same beam are sent in the order the turn unit sees them, so the sum unit never
takes a response of the old run for the new one.

The sum unit counts, per beam, the restarts it has applied whose marker has not yet come back from the turn unit. A
marker is in flight from the restart's admission until the turn unit's queue releases it, so the count is bounded by
the spectra that the queues between them can hold: every descriptor of the input FIFO (9 in the large build), three
spectra for the initialization and for each merge level (15), and in the turn unit its two row registers, its open
spectrum and its queue of eight entries (11). That is at most 35 in the large build and 26 in the small one, and the
count has six bits, so it never wraps.

A restart does not walk the sets it drops. When it is applied, the scheduler works out how many open sets of the beam
it drops (the run's open blocks past those it keeps, and the kept sets of the restart before when it finds them not
yet started) and adds that number to the beam's count of drops owed. The scan pays the count off one set at each
visit of the beam, raising ``CNT_DROP_RESTART`` once a visit. The beam's new run is scheduled at once, and further
restarts add to the same count, so any sequence of restarts counts every dropped set exactly once. For example, seven
open sets dropped by a restart to a lower index are all counted within about 7 x ``FDMT_BEAMS`` clocks, however many
restarts follow on the next spectra. The count is cleared when the enable is set, like the rest of the beam's state.

Samples from ``mfb_fdmt_sum`` to ``mfb_fdmt_out``, one sample a clock at most:

======================= ========= ===================================================================================
signal                  width     meaning
======================= ========= ===================================================================================
``sum_valid``           1         a sample is offered
``sum_ready``           1         driven by the output unit: the sample is taken
``sum_sample``          16        the scaled and saturated sample
``sum_first``           1         sample 0 of a block
``sum_last``            1         sample T - 1 of a block
``sum_beam``            beam      the block's beam, valid with ``sum_first``
``sum_trial``           10        the block's trial, valid with ``sum_first``
``sum_index``           64        kT, valid with ``sum_first``
``sum_restart``         1         the first-block flag, valid with ``sum_first``
======================= ========= ===================================================================================

A block has begun, for the disable and cut rules, once its first sample has been offered on ``sum_valid``. A sample
once offered stays offered until the output unit takes it, and the output unit takes a sample whenever its two-beat
buffer is not full, so the first sample of a block already summed is offered as soon as the block before it has its
last beat in the buffer.
``CNT_SETS`` counts when the set's last sample has been taken and no read is outstanding.

Every output of ``mfb_fdmt_sum`` is driven by a flop, so that a unit laid out alone keeps its whole output budget for
its clock tree and port buffer. The head of the adder's output FIFO (``sum_valid``, the sample and its tags) sits in
registers loaded from the FIFO's next state, and ``sum_idle`` is loaded from the next state of the sequencer, the
adder and the fetch engine. Both behave clock for clock as if they were decoded from the state. The enable is the one
input that the head's cut needs a clock ahead, so the adder uses the enable of the clock before. A disable therefore
reaches the FIFO's head a clock after it takes effect, and a block whose first sample reaches the head in that clock is
sent whole.

Read data from memory is registered before it is written into the caches. The beat register (valid, data, last beat
and error bit) drives the cache write, the burst tracking, the error flags and the ring guard, so all of them move a
clock later together. A buffer is written a clock after its beat is accepted and is marked done, and read, only after
its last beat is written. ``m_axi_rready`` is unchanged, because the register takes a beat every clock.

``mfb_fdmt_regs`` drives the configuration (enable and its first clock, ``ACTIVE``, ``OUT_OFFSET``, ``OUT_SHIFT``,
``FILL``, ``BASE``), the plan write port (``plan_we``, ``plan_table`` of 4 bits, ``plan_entry`` of 16 bits,
``plan_data`` of 28 bits, to the tree and the sum unit, only while idle), the mask write port and the swap request to
the input unit, and takes the counter event pulses, the status and error bits, and an idle bit from every unit.
Registers that need idle never change while a unit uses them.

RAMs
----

Every RAM over 4,096 bits is behind the RAM wrapper. The table gives the bits that each unit holds with the
capacities of the build files, where ``UPPER[m]`` and ``LOWER[m]`` are the most upper (delayed) and lower (current)
operand rows of merge level m over the supported band range and L\ :sub:`m` the ring length of level m.

=============================== ================================================ ============= ==========
RAM                             size                                             large (bits)  small
=============================== ================================================ ============= ==========
in: FIFO                        (beams + 1) x N\ :sub:`f` x 8                    73,728        1,536
in: descriptors                 (beams + 1) x 68                                 612           204
in: mask banks                  2 x N\ :sub:`f`                                  2,048         128
tree: initialization history    beams x N\ :sub:`f` x 3 x 8                      196,608       3,072
tree: delay rings               sum over m of beams x ``UPPER[m]`` x             5,505,024     10,240
                                L\ :sub:`m` x 16
tree: current-spectrum buffers  sum over m of 2 x ``LOWER[m]`` x 16              106,496       3,584
tree: plan tables               N\ :sub:`f` x 3 + sum over m of                  29,952        1,760
                                N\ :sub:`f`/2\ :sup:`m` x 28
turn: tile buffer               beams x ``ROWS[K]`` x 8 x 16                     1,130,496     8,192
sum: sub-band caches            S x 2 x ``CACHE_BEATS`` x 128                    2,359,296     81,920
sum: plan tables                S x 34                                           2,176         272
total                                                                            9,406,436     110,908
=============================== ================================================ ============= ==========

The FDMT dedispersion front end architecture (Units and data flow) puts the large build at about 8 Mbit, with 4 to 5
Mbit of delay rings, about 2 Mbit of tile buffer and about 2 Mbit of caches. We land at 9.4 Mbit. The delay rings are
5.5 Mbit because every ring of a level has the length of the level's largest shift rounded up to a power of two, and the
level-4 rings alone take 2.4 Mbit. The tile buffer holds one tile per beam, 1.1 Mbit, because a row's beat leaves when
slot 7 arrives, long before the same row's slot 0 of the next tile, so a short queue of beats in front of the master is
enough. The caches take 2.4 Mbit at 144 beats, the narrowest band's 137 rounded up to a multiple of 16.

The input FIFO has one place more than beams. A spectrum cut short by the next index's first header is complete only at
that header, and it keeps its place while that index's spectra arrive, so without the extra place the last of them would
overflow. The extra place is a RAM of its own, one spectrum deep, beside a main RAM of ``FDMT_BEAMS`` spectra, so that
each is a power of two deep and no read passes its end. Rounding one RAM up to 16 places instead would cost the large
build 57,344 bits (14 more register-file macros) for seven places that are never used. The slot pointers wrap at
``FDMT_BEAMS`` + 1, and the descriptors are read by slot number for the same reason.

Capacities
----------

The capacities come from the plan generator run over every integer F from 2 N\ :sub:`f` to 100 N\ :sub:`f` with the
build's trials (100,353 plans in the large build, 6,273 in the small one). Every plan of that range keeps its
initialization rows within 4 and its rows within the 16-bit bound.

============================ ============================================ ====================================
figure                       large (m = 0 to 4)                           small (m = 0 to 3)
============================ ============================================ ====================================
largest ``PLAN_ROWS[m]``     2,051, 1,539, 1,283, 1,155, 1,091 (F 2,264)  80, 48, 32, 24 (F 419)
``ROWS[m]``                  2,064, 1,552, 1,296, 1,168, 1,104            80, 48, 32, 32
largest upper rows, m >= 1   1,024, 768, 640, 576                         32, 19, 16
``UPPER[m]``                 1,024, 768, 640, 576                         32, 32, 16
largest lower rows, m >= 1   1,180, 843, 679, 597                         48, 32, 18
``LOWER[m]``                 1,184, 848, 688, 608                         48, 32, 32
largest shift, m >= 1        3, 6, 11, 21                                 1, 1, 2
L\ :sub:`m`                  8, 8, 16, 32                                 4, 4, 4
largest ``PLAN_WINDOW``      137 (F 16,126)                               34 (F 128)
largest row of a sub-band    4, 7, 12, 22, 43                             2, 2, 3, 5
============================ ============================================ ====================================

Verification
------------

The front end's transaction-level model (``dv/fdmt/model``) is written from the specification, with a plan generator
of its own in exact integer arithmetic and a float dedispersion with exact f^-2 delays. Its self-checks (``make
test-fdmt_model``) compare the plan tables with their definitions, the integer FDMT with a direct sum along every
trial's path, the C generator's plans with the model's, and the S/N of dispersed pulses with the float dedispersion.
The top-level tests drive ``mfb_fdmt`` on the small build with the spectrum driver and the memory model of
``dv/fdmt/tb/fdmt_env.py``, and compare every output block with the model sample for sample, together with the
counters, status and interrupt at the end of each case. The memory model flags any read of a beat whose write has no
response yet, any burst across 4 KB or the ring's end, and any beat with unknown data. The bound checkers run in every
case and arm at the first falling edge of their unit's reset, so the testbench sets the reset synchronizer high before
that edge (the random start can leave it low, and the synchronized reset would then never fall).

=================================================== ==========================================================
case                                                test
=================================================== ==========================================================
dispersed pulses at several trials, widest and      ``fdmt_traffic.test_pulses_widest_band``,
narrowest supported band                            ``fdmt_traffic.test_pulses_narrowest_band``
full-rate input, sets back to back, 100-cycle       ``fdmt_traffic.test_full_rate``
latency, ``tready`` never low, the latency bound
for a set with none ahead and the bound plus the
sending time of the sets ahead for the others
short spectra ended by the next set's first         ``fdmt_input.test_short_spectra_at_set_boundaries``,
header, with the next set 2 (``PLAN_ROWS[0]`` +     ``fdmt_input.test_short_spectrum_before_the_shortest_interval``
64) + 300 clocks on or at the shortest absorbed
interval
latency bound with a short spectrum and both        ``fdmt_input.test_latency_behind_a_short_spectrum``
closing spectra of a block in the input FIFO
latency bound counted from the header that ends a   ``fdmt_input.test_latency_from_the_ending_header``
short closing spectrum, sent a bound after its
last data beat
gap leaving a partial tile, restart flag, restart   ``fdmt_restart`` (twelve cases)
to a lower index, overflow, eight restarts to lower
indices behind held write responses, two restarts
before the kept sets start, the cut point of a
lower restart, a second restart while the drops of
a lower restart are counted, three lower restarts
in a row, a restart flag after a restart that
finds leftovers, a third restart while the drops
of the one before are counted, a restart flag one
past a kept block's span, in the middle of a beat
ring overtaken by a stalled bank, long write        ``fdmt_memory.test_ring_overtaken``,
responses that hold stage 2 on the written-through  ``fdmt_memory.test_long_write_latency``
index
write error, read error, input overflow             ``fdmt_errors`` (three cases)
mask swap under traffic, mask write while pending   ``fdmt_swap`` (two cases)
disable and re-enable, disable with the bank        ``fdmt_disable`` (three cases)
stalled mid-set, ``CNT_SETS`` against the last
beats and the cut point of a disable
every register's reset value and access rule, the   ``fdmt_regs`` (five cases)
plan window, a plan that does not fit
reset under traffic and an access after it          ``fdmt_reset.test_reset_under_traffic``
short large-build run with one beam and four        ``fdmt_large.test_large_short_run``
trials
full-rate input with every trial, 8 beams in the    ``fdmt_measure_large.test_full_rate_input``,
large build, rows in memory against the model,      ``fdmt_measure.test_full_rate_input``
memory port, stage-2 pace and latency               (``make measure-fdmt``)
one block set of 40 pulses with every trial (large  ``fdmt_measure_large.test_pulse_block_sets``,
build), 48 pulses in 8 sets (small): stage-2 pace,  ``fdmt_measure.test_pulse_block_sets``
latency, reads, sent samples equal to the model     (``make measure-fdmt``)
sensitivity of the model's block sets on the same   ``fdmt_measure_large.test_pulse_sensitivity``,
pulses                                              ``fdmt_measure.test_pulse_sensitivity``
two block sets in time, a lost spectrum sent again, ``fdmt_mutants`` (four cases, with a cycle watchdog)
seven and nine restarts behind held write responses
front end chained into the bank, sensitivity        ``fdmt_system.test_pulses_through_the_bank``
single pulses at their trial in the bank's lists    ``fdmt_system.test_single_pulses_at_their_trial``
=================================================== ==========================================================

``make measure-fdmt`` runs the measurement cases on both builds outside CI, with the model's sensitivity checks, and
prints every figure on a line marked ``MEASURE``. The absorbed interval, the latency bound and a set's sending time of
about A (T + 4) clocks are the specification's. The memory port's budget (under 15% of the port in steady state) and
the sensitivity rule (a pulse injected at trial d0 peaks at d0 or a neighbour, with at least 90% of the S/N of a float
dedispersion with exact delays) come from the FDMT dedispersion front end architecture (Budgets). The pulse cases put
many pulses in one block so that they share its dedispersion. Their arrivals keep at least 0.7 of their spacing apart
and their trials rise with arrival, because a pulse of a later trial sitting just before another runs almost parallel
to its path for hundreds of channels and lifts its S/N. The large build's pulse case runs one beam for one block set,
about 5.4 million clocks, since a block needs T + A - 1 = 2,047 spectra and stage 1 takes about 2,115 clocks each.
Eight beams would take eight times as long, so its port share is the one beam's measured beats scaled to eight.

Each unit has a testbench of its own (``dv/unit/fdmt_in``, ``fdmt_tree``, ``fdmt_turn``, ``fdmt_sum``, ``fdmt_out`` and
``fdmt_regs``) with a reference written from the specification's rules, and a bound checker with concurrent assertions
on its handshakes, FIFOs and invariants (``dv/sva/fdmt_sva.f``). The checker of stage 2 asserts the read-after-write
rule and the ring guard in every simulation. At every read burst, the burst's set must have its whole span written
through in its own run (the current run, or the run before for a set that a restart kept), and the burst must end at or
below the beat holding the span's last spectrum. Note that this beat can hold the next run's first spectra as well.
Bounded SymbiYosys jobs prove both at reduced size, and cover jobs show that their reads are reached
(``verification.rst``, Formal proofs, FDMT front end). The cover points of the corner cases above are in
``dv/coverage/mfb_fdmt_plan_cover.sv``, and the block's ten mutant rows (draw 7) are described in
``dv/mutants/README.rst``.
