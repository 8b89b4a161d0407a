Murray-MFB microarchitecture
============================

Murray-MFB is a chain of units joined by a slot stream. The decimator issues one level sample (a slot) per clock, and
every slot flows through the normalizer, the filter bank, the selector, the peak detector and the time unit at a fixed
latency with no backpressure. Candidates then enter the clustering FIFO, and from there the back end (clustering,
top-K, ring writer) runs on valid/ready handshakes. The scheduler only issues a slot when the clustering FIFO has room
for every event that the slots already in flight can still produce, so the datapath never needs to stall. Everything
is on one clock with one active-low asynchronous reset, synchronized once in ``mfb_rst_sync``.

Unit interfaces
---------------

The port lists are fixed by ``rtl/mfb_top.v``. Field positions of every packed bus are localparams in
``rtl/include/mfb_defs.vh``, and build sizes come from ``mfb_build.vh`` in the build's include folder.

Slot stream
~~~~~~~~~~~

Each datapath unit ``U`` drives ``U_slot_*`` towards the next one. A slot is valid for one clock.

============== ======================= ========================================================================
signal         width                   meaning
============== ======================= ========================================================================
valid          1                       a level sample is present
level          ``MFB_LEVEL_W``         octave level L
pos            ``MFB_POS_W``           level-sample position in the block, 0 to ``(MFB_BLOCK >> L) - 1``
first          1                       first slot of a series-block (always level 0, pos 0)
last           1                       last slot of a series-block (level ``MFB_LEVELS-1``, last pos)
bank           1                       context bank of the series (which of each unit's two state banks)
desc           ``MFB_DESC_W``          series descriptor, valid only while ``first`` is asserted
short          1                       the block was cut short by a framing error, valid only with ``last``
data / y / ... unit specific           ``dec``: level sample with ``pad``; ``norm``: Q8.8 sample; ``fir``: all
                                       template outputs ``y``, their group delays ``gd`` and the window's rail
                                       flag ``sat``; ``sel``: ``y``, ``gd``, ``sat``, ``best`` and ``best_k``
============== ======================= ========================================================================

A unit must register the descriptor when ``first`` passes and present it downstream with its own ``first``. The
order of slots inside a series-block is the post-order given in the interface specification, and consecutive series
follow each other with no idle slot when the next series is ready.

The template outputs are packed with template k in bits ``[k*MFB_SNR_W +: MFB_SNR_W]`` and group delays in
``[k*MFB_GD_W +: MFB_GD_W]``.

Series descriptor
~~~~~~~~~~~~~~~~~

====================== ===== ==============================================================================
field                  bits  meaning
====================== ===== ==============================================================================
beam                   3     beam of the series
trial                  10    DM trial of the series
index                  64    sample index from the block header
verdict                2     ``MFB_VERDICT_CONT``, ``MFB_VERDICT_GAP`` or ``MFB_VERDICT_SEED``
cbank                  1     coefficient and threshold bank of the block set
bset_start             1     this series-block opens a block set (it closes any open set of the beam first)
bset_end               1     this series-block is the last active trial, so the set closes after it
break                  1     the block set was opened by an order break
====================== ===== ==============================================================================

``mfb_ingest`` fills every field except the verdict, which ``mfb_ctx`` inserts from ``mfb_time`` before handing
the descriptor to ``mfb_dec``.

Context banks
~~~~~~~~~~~~~

Every stateful unit (``mfb_norm``, ``mfb_fir``, ``mfb_peak``, ``mfb_time``) keeps its per-series state in two banks.
``mfb_ctx`` owns the bank life cycle: it loads a free bank, hands the series to the scheduler with that bank number,
waits for every unit to retire the bank, reads it out for the writeback, and only then treats it as free again.
Units never refuse a load and never decide the state of a bank themselves.
``mfb_fir`` and ``mfb_peak`` keep one state word per level and bank (the filter history and the peak look-back) in
``mfb_level_bank``, which implements the load, clear, writeback read and retire rules below for both of them.

Load bus
  ``ctx_ld_valid``, ``ctx_ld_bank``, ``ctx_ld_beat`` and ``ctx_ld_data`` carry one 128-bit beat of a record. A unit
  writes the beats of its own range (see the record layout in the interface specification) into the named bank and
  ignores all others. The bank is never in use while it is loaded.

Verdict
  After the last beat of a load, ``mfb_ctx`` pulses ``ctx_chk_valid`` with the bank, the header's sample index, whether
  the record is present and the first-block flag. ``mfb_time`` answers with one ``time_verdict_valid`` pulse a fixed
  two clocks later, giving the continuity verdict.

Start of a series
  A unit switches to a bank when the ``first`` slot carrying that bank number reaches it. The descriptor's verdict
  tells it what to do with the loaded state: continue (use it), gap (clear filter history and peak look-back, keep the
  statistics) or seed (ignore it all).

Retire
  A unit pulses ``U_retire_valid`` with ``U_retire_bank`` once the series' ``last`` slot has passed it and all of its
  own work for that series is done (for ``mfb_norm``, after the deepest level's sorts and reciprocal). It pulses
  exactly once per series. After the pulse the bank contents must stay stable until the unit next sees that bank in a
  ``first`` slot.

Writeback read
  ``ctx_wb_valid``, ``ctx_wb_bank`` and ``ctx_wb_beat`` request one beat. Exactly one clock later each unit drives
  ``U_wb_data`` with that beat of its state, or zero when the beat is outside its range, so ``mfb_ctx`` can OR the four
  buses. The writeback is only requested after all four units have retired the bank.

Candidate events and credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mfb_peak`` emits at most one candidate per slot, aligned with a later slot of the same series. ``mfb_time`` turns
each slot into at most one event bundle (``time_ev_valid``, ``time_ev_data``), which may carry a series start, a
candidate and a series end together. The bundle is written into the clustering FIFO in ``mfb_clus``, which reports
its free entries on ``clus_fifo_free``. ``mfb_time`` pulses ``time_slot_done`` for every slot that passes its
output, event or not. ``mfb_dec`` counts the slots it has issued that have not yet passed (each may still produce
one bundle) and issues a slot only while that count is below ``clus_fifo_free``.

Back end
~~~~~~~~

``mfb_clus`` sends closed clusters to ``mfb_topk`` as 256-bit candidate records on ``clus_out_*`` and ends each block
set with one list-header template (``clus_out_end``) whose index, beam, closed, forced, flag and bank fields are
filled. ``mfb_topk`` fills the count and discard fields and sends the list (header first, then the kept
records in order) to ``mfb_coin`` on ``topk_lst_*``. ``mfb_coin`` passes it on to ``mfb_out`` on ``coin_lst_*``, with
the same signals and framing, after the coincidence judgement fills the mask, flag and count fields. ``mfb_out``
writes the list to the ring and pulses ``out_set_done`` with the list's bank for every list that is not a flush list,
which lets ``mfb_regs`` finish a pending bank swap.

Triggers come from one of two places, chosen by ``regs_coin_mode``, which only changes while idle. With the mode off,
``mfb_out`` takes them from the records it accepts on ``coin_lst_*``, as before the coincidence stage existed. In the
flag and drop modes it takes them only from ``coin_trg_*``:

=================== ======================= ==========================================================================
signal              width                   meaning
=================== ======================= ==========================================================================
``coin_trg_valid``  1                       one candidate record of the arriving list, in list order; no ready,
                                            ``mfb_out`` takes one every clock
``coin_trg_rec``    ``MFB_TRIG_W``          words 0 and 1 of the record
``coin_trg_bank``   1                       the list's bank, which selects ``TRIG``
``coin_trg_veto``   1                       the veto holds for this record (``COIN_CTRL.veto`` and at least
                                            ``COIN_BEAMS`` beams in its mask after its pass)
=================== ======================= ==========================================================================

``mfb_out`` compares the record's S/N with ``TRIG`` of its bank. A record below it is ignored, a vetoed one pulses
``out_cnt_trig_veto``, and any other is queued or dropped exactly as before.

``mfb_coin`` gets from ``mfb_regs`` the mode and veto bit (``regs_coin_mode``, ``regs_coin_veto``), ``regs_coin_time``,
``regs_coin_trial``, ``regs_coin_beams``, ``regs_active_beams``, ``regs_idle`` (the key store and latest indices are
cleared while it is high) and ``regs_coin_drain``. ``mfb_regs_ctrl`` raises ``regs_coin_drain`` during a drain once
every unit ahead of ``mfb_coin`` has stayed idle for the settle clocks, and holds it until idle. ``mfb_coin`` reports
``coin_idle`` (nothing held, stored or being sent), which joins the back end's idle, and pulses the counter events
``coin_cnt_flag`` and ``coin_cnt_drop`` (record counts of a judged list, ``MFB_COIN_COUNT_W`` bits) and
``coin_cnt_partial``.

Counters
~~~~~~~~

Units report events on ``U_cnt_*`` pulses (or small amounts for ``ingest_cnt_missing``, ``topk_cnt_discard``,
``out_cnt_cand_drop``, ``coin_cnt_flag`` and ``coin_cnt_drop``). ``mfb_regs`` holds every counter.

Units as built
--------------

Ingest
~~~~~~

``mfb_ingest`` frames the input stream. A header beat always ends the current block, so a lost data beat or a lost
``tlast`` never costs the next block. A block that ends early is padded with zero beats marked as padding, and extra
or stray data beats are dropped and counted. ``s_axis_tready`` comes straight from a flop, so no input port reaches
an output port through logic. The ready for the next clock is worked out from the framing state, the FIFO levels and
the enable after this clock, and it cannot depend on whether the beat on offer is a header. A header that arrives in
mid-block is therefore taken at once into a holding register, the block is padded, and the held header is taken up
from there once the block is enabled and the header FIFO has room. Each accepted header is checked against the open block set one clock
after it is captured, and its descriptor goes to the context manager through a short FIFO. That lets the descriptor
run ahead of its samples, which wait in a 64-beat FIFO in front of the decimator, and gives the context manager about
500 clocks of warning in the large build.

Context manager
~~~~~~~~~~~~~~~

``mfb_ctx`` turns every header descriptor into one 64-beat read of the series' record, which goes beat by beat onto
the load bus into the next context bank. The two banks are used in strict turn. Once the four stateful units have
retired a bank, the bank is read back over the writeback bus and sent as one 64-beat write. A fetch waits while its
series sits in any bank that is not free or in a write whose response has not arrived, so a series that comes back
quickly always reads its own writeback. The rules were model-checked in Murphi before the RTL was written (see
``ctx_model.rst``).

The record holds no decimator partial sums and no open clusters. A block is a whole number of samples at the deepest
level (1,024 raw samples make 32 at level 5), so the decimator never has a partial sum left at a block end and keeps
none in the record. Open clusters are per beam, not per series, so they stay on chip in the clustering unit's carry
store and are never fetched.

Beat 63 carries the record's check word, the CRC of beats 0 to 62. Two instances of ``mfb_ctx_crc`` keep a running
CRC, one over the beats as they enter the write buffer and one over the beats on the load bus. The writeback puts
its CRC into beat 63. On a fetch the CRC is already in a register when beat 63 arrives, so its compare joins the
other frame checks of that beat and the verdict request goes out at the same clock as before. A CRC step takes a
whole beat in one clock. It is linear in the running CRC and the 128 data bits, so a function works out at
elaboration which of the 160 inputs feed each CRC bit (70 to 89 of them), and synthesis builds one XOR tree per bit.

Decimator and scheduler
~~~~~~~~~~~~~~~~~~~~~~~

``mfb_dec`` takes one beat of four raw samples at a time and issues the block in post-order, one slot per clock. A
level sample is the sum of the slot just issued (its odd child) and the even child held in a per-level register, so
the whole tree needs one adder. Slots are issued only while the clustering FIFO has room for one event bundle from
every slot still in flight.

Normalizer
~~~~~~~~~~

``mfb_norm`` scales every level sample by the baseline and reciprocal that were loaded with its series, so nothing is
buffered. The scaling pipeline sits in ``mfb_norm_scale``. A slot leaves ``mfb_norm`` seven clocks after it enters,
because the scaling multiply is cut into short slice products whose sum is split over two stages. The difference and
the reciprocal are registered once for each row of partial products that reads them (three copies of the difference,
one per reciprocal slice, and two of the reciprocal, one per half of the difference), so no operand bit drives more
than one multiplier. With a single register, one reciprocal bit drove 32 loads without a buffer and left the timer
with under 30 ps to spare. The copies sit in an ``always`` block with the ``keep`` attribute, because synthesis
otherwise joins equal registers. The loaded
statistics are looked up by level and bank in the slot's own clock and registered, so the offset subtract starts
from flops. This is safe because a bank is only loaded while it is free. Meanwhile ``mfb_norm_collect`` keeps each
level's 32 strided samples with their clip flags. Once a level is complete, its set goes through the shared 32-input
odd-even merge sorter twice (median, then the deviations for the MAD) in ``mfb_norm_stats``, then through the
smoothed update (``mfb_norm_update``) and one of two reciprocal dividers (``mfb_norm_div``). The update registers
its operands before it subtracts, for the same reason as the scaling, and its result is ready four clocks after the
new median and sigma. New values go to a second set of per-bank registers that only the writeback reads, because the
series that produced them is still being scaled by the old ones. The sorting networks and their proofs are described
in ``sorting.rst``.

Filter bank and selector
~~~~~~~~~~~~~~~~~~~~~~~~

``mfb_fir`` shifts every normalized sample into its level's history in the series' context bank and registers the
whole window of taps. The unscattered templates fold their symmetric taps with a pre-adder. Every template multiplies
all its taps over two stages, and a pipelined adder tree (``mfb_fir_tree``) sums the products with one adder level per
stage. A whole 12 by 17 bit product does not fit in one clock, so the sample is cut into two unsigned six-bit slices
and a signed top slice, the three partial products are registered, and the next stage adds them up. Both coefficient
banks are flops, and the group delays of the block set's bank travel with every slot. A slot leaves ``mfb_fir``
5 + log2(taps) clocks after it enters, which is 9 clocks in the small build and 10 in the large one.
``mfb_sel`` is a pipelined argmax with ties to the lower index.

Peak detector
~~~~~~~~~~~~~

``mfb_peak`` keeps, per level and context bank, every template output of the last two samples. A slot confirms the
previous sample of its level as a peak when that sample rose above its predecessor, beat the threshold of its own
block set, and is not below the new one. The time fraction and the tau refinement are parabola vertices divided out
in pipelined restoring dividers (``mfb_peak_div``), and the candidate leaves with the slot that confirmed it.

The tau estimate needs one more vertex per template. We fit a parabola through each template's three outputs,
round its vertex offset to sixteenths (one divider per template, and the quotient only has to be resolved up to 32,
because the offset is clamped to one level sample), and evaluate the parabola there as an exact integer with small
multiplies. The largest of those vertex values picks the tau template, and the tau refinement then runs on
vertex values instead of raw outputs. Comparing vertex values rather than the outputs at n matters because the tau
1, 2 and 4 templates peak up to 0.6 level samples apart, so at a sub-sample arrival phase of about half a sample the
output at n favours the wrong neighbour. Every level also keeps the S/N of its last unscattered peak and a saturating 5-bit count of level
samples since it, both in the context look-back, so that the scattered templates' second maximum behind an
unscattered pulse can be recognized and its tau dropped.

In the RTL, ``mfb_peak_tau`` holds one ``mfb_peak_vertex`` per template and a compare tree with one level per stage.
The interior refinement is divided for both widths while the tree is still deciding, and the winner's width picks one
of the two quotients. Its 36-bit denominator takes two stages, because its two adds in a row do not fit in
one clock. The refinement divider gives each quotient step two clocks, the lower half of its 36-bit trial subtract
in the first and the upper half and the remainder pick in the second, because the whole borrow chain and the pick
left too little margin in one. The vertex value's two
products (the offset times the magnitude of c - a, and the square of the offset times half the denominator) are
each formed as two partial products, of the lower and upper bits of their wide operand, and the final sum takes
all four. The candidate and its confirming slot leave ``mfb_peak`` 21 clocks after the slot enters, in both builds,
although the small build has no refinement to wait for.
The shadow record of each level (the S/N of its last unscattered peak and the distance to it) needs the tau template
of every peak, so it is kept in a second ``mfb_level_bank`` and updated at the end of that pipeline, in slot order.
The bank therefore retires as the series' last slot leaves ``mfb_peak``, not one clock after it enters.

Saturation flag
~~~~~~~~~~~~~~~

The normalizer's clamp at 128 sigma is the only saturation in the datapath, so the flag starts in ``mfb_fir``. For
every slot it ORs a rail compare (``16'h7FFF`` or ``16'h8000``) over the slot's filter window, which is the delay line
of its level and bank plus the new sample, and the bit travels with the template outputs through ``mfb_sel``. The
peak look-back keeps the bit of its two samples beside their outputs, two more bits in the context record, and a peak
ORs the bits of n - 1, n and n + 1. The clustering ORs the flags of every member into its entry. We compare against
the rails rather than carry a clamp bit because the delay line is restored from the context record, which holds only
the 16-bit samples.

In the RTL, ``mfb_peak`` keeps the two bits of every level in a third ``mfb_level_bank``, placed after the shadow
record and updated in the slot's own clock like the look-back, and the peak's bit travels to the candidate output
beside the pipeline's other flags. ``mfb_time`` carries it in the event bundle (``MFB_EV_SAT_BIT``). The table keeps
it in the carry word (``MFB_ENTRY_SAT_BIT``), so a carried entry keeps it, and ORs it on every join and fold.

Tau estimate and its limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before changing the estimator we measured how far an estimator can go (``test_tau_bounds``), on pulses at every
level, width, tau state (none included) and sub-sample phase. Two choices are scored, and both are told the true
arrival to within one level sample, which the bank never is.

Ideal
  A float matched filter for every grid hypothesis (width and raw-sample tau) runs at raw resolution and four raw
  phases on float input of its own. It searches the arrival within one level sample of the truth and takes the
  largest output. It sees the raw data, and we take it as the limit of any estimator.

Bank fit
  It sees only the model's own fixed-point filter outputs, seven samples of every template on every level around the
  lag at which that template should peak for a given arrival. For every arrival in eighths of a level sample within
  one level sample of the truth, it correlates them (normalized) with the outputs that every hypothesis (level, width
  and tau state, at eight phases) predicts, and the best arrival and hypothesis give the tau.

In CI the test runs one round of pulses per band in the large build (144 scattered and 48 unscattered pulses) and
three in the small one (96 of each). Each cell gives the share of scattered pulses with the injected raw tau, then the
share of unscattered pulses called unscattered:

========= ============= ============= ============= =============
S/N       large, ideal  large, fit    small, ideal  small, fit
========= ============= ============= ============= =============
15-20     97.2%, 83.3%  67.4%, 75.0%  100%, 99.0%   79.2%, 96.9%
20-30     99.3%, 95.8%  68.8%, 79.2%  100%, 100%    90.6%, 96.9%
30-50     100%, 100%    72.2%, 79.2%  100%, 100%    88.5%, 91.7%
50-128    100%, 100%    77.1%, 83.3%  100%, 100%    92.7%, 94.8%
above 128 100%, 100%    75.0%, 91.7%  100%, 100%    91.7%, 96.9%
========= ============= ============= ============= =============

The ideal filter meets the target in every band, so the grid itself is not the limit. The bank fit falls well short
of it in the large build and at S/N 15 to 20 in both builds, so it is no bound on what the bank's outputs hold.
``test_fit_bound`` repeats the bank fit at S/N 15 to 20 on pulses of its own, one round in CI and 30 rounds (large)
or 120 rounds (small) under ``make tau-study``, which gave:

===== ================ ============== ===== ============== ======================
build scattered pulses injected tau   share standard error distance from 90%
===== ================ ============== ===== ============== ======================
large 4,320            2,804          64.9% 0.73%          -34.6 standard errors
small 3,840            3,139          81.7% 0.62%          -13.2 standard errors
===== ================ ============== ===== ============== ======================

The unscattered and the scattered templates peak 13 level samples apart in the large build (5 in the small one), so a
peak sees each group near its maximum only in its own member, and every member holds just three samples of each
template. The study ``test_tau_estimators`` scores, on the pulses of ``test_tau_study`` and beside the holder, two
attempts that fit the hardware and two more fits that are told the arrival as the bank fit is:

Ladder
  For every raw-sample tau it keeps the largest vertex value of any member and template with that tau, divided by a
  gain per level and template (the template's mean vertex value on its own noise-free pulse of unit S/N over eight
  phases), and the largest rung wins.

Member fit
  Every member's three samples of every template around its peak are correlated (normalized) against the same
  samples of noise-free pulses of every width, tau state and eighth-sample phase at the member's own level, from the
  specification's templates. The member and hypothesis that fit best give the tau. Its 64 patterns of 24 samples take
  1,536 multiply-accumulates per candidate in the large build.

Level fit
  The bank fit with the same arrival search, but each level is fitted on its own with its own hypotheses, and the
  level and arrival whose normalized correlation is highest give the tau.

Peak fit
  The bank fit with the same arrival search and one sample per template and level, at each template's expected peak.

In CI the study runs one round at S/N 15 to 20 (144 scattered and 48 unscattered pulses in the large build, 32 of
each in the small one), checks the pulse counts and checks that the ladder and the member fit stay below the target
there. Each cell gives the share of scattered pulses reported with the injected raw tau, then the share of
unscattered pulses reported unscattered:

===== ============= ============= ============= ============= =============
build holder        ladder        member fit    level fit     peak fit
===== ============= ============= ============= ============= =============
large 89.6%, 12.5%  80.6%, 33.3%  81.9%, 22.9%  90.3%, 66.7%  21.5%, 87.5%
small 81.2%, 25.0%  71.9%, 59.4%  78.1%, 65.6%  100%, 84.4%   28.1%, 100%
===== ============= ============= ============= ============= =============

``make tau-study`` runs the same study in every band, with three rounds below S/N 128 in the large build and in
every band of the small one. A band then has 432 scattered and 144 unscattered pulses in the large build (144 and 48
above S/N 128), and 96 of each in the small build:

========= ============= ============= ============= ============= =============
S/N       holder        ladder        member fit    level fit     peak fit
========= ============= ============= ============= ============= =============
**large**
15-20     86.1%, 13.9%  69.7%, 34.0%  84.5%, 24.3%  83.3%, 63.2%  22.9%, 86.8%
20-30     91.0%, 13.2%  80.1%, 34.0%  94.0%, 29.9%  93.3%, 69.4%  26.9%, 90.3%
30-50     94.0%, 13.9%  77.8%, 34.7%  95.6%, 40.3%  97.0%, 87.5%  34.0%, 90.3%
50-128    91.0%, 13.2%  79.9%, 31.9%  95.1%, 63.2%  99.3%, 95.1%  32.2%, 86.8%
above 128 90.3%, 10.4%  79.2%, 12.5%  87.5%, 60.4%  96.5%, 95.8%  31.9%, 93.8%
**small**
15-20     75.0%, 32.3%  62.5%, 60.4%  81.2%, 68.8%  92.7%, 78.1%  38.5%, 89.6%
20-30     65.6%, 33.3%  61.5%, 52.1%  86.5%, 69.8%  97.9%, 91.7%  33.3%, 96.9%
30-50     76.0%, 30.2%  66.7%, 61.5%  91.7%, 94.8%  93.8%, 94.8%  42.7%, 92.7%
50-128    66.7%, 30.2%  58.3%, 53.1%  94.8%, 93.8%  97.9%, 96.9%  41.7%, 92.7%
above 128 57.3%, 29.2%  55.2%, 38.5%  96.9%, 89.6%  96.9%, 99.0%  47.9%, 94.8%
========= ============= ============= ============= ============= =============

This study counts every pulse, flagged or not.

The ladder reports the injected tau less often than the holder. A finer level sees the pulse wider than both of its
widths and credits the extra width to a longer tail, usually with a larger vertex value than the pulse's own level,
and the gains do not undo that. The member fit removes part of the unscattered bias, but three samples separate
neighbouring taus too weakly at S/N 15 to 20, where it misses in both builds. The peak fit shows that a single value
per template does not do once the arrival is searched. The level fit meets the target from S/N 20 up in the large
build and in every band of the small one, but not at S/N 15 to 20 in the large build (83.3%, below the holder). It
also needs a longer look-back of both template groups on every level and the arrival search, which the peak unit
does not keep.

Neither attempt that fits the hardware meets the target at S/N 15 to 20, so the holder stays as specified, and so
does its class-first order. A scattered member therefore replaces an unscattered best member at any S/N and level
distance, and a record can give an unscattered template beside a scattered tau from a finer member. Changing that
order changes the RTL and its tests, so it is not done in this release. The holder's misses stand in the known-issues
list.

Time of arrival
~~~~~~~~~~~~~~~

``mfb_time`` returns the continuity verdict two clocks after a record is loaded. Every slot then passes a four-stage
pipeline that stamps its candidate and leaves as one event bundle for the clustering FIFO. Only the low 23 bits of
the 68-bit stamp need an add, because the scaled offset less the group delay fits in 23 bits. Above them the stamp is
the index less one, the index or the index plus one, depending on the offset's sign and the carry out of the low
add. Each context bank keeps its upper index stepped both ways, formed over the two clocks after its descriptor
arrives (the lower half first), so the pipeline's last stage only picks among the three values.

Clustering
~~~~~~~~~~

``mfb_clus`` queues event bundles in a 64-entry FIFO and takes them apart into series start, candidate and series end
steps. The table (``mfb_clus_table``) holds 64 open clusters in flops and takes one candidate per clock. It matches a
candidate against every entry in one stage (``mfb_clus_match``) and updates the table in the next, with the pending
update forwarded into the following match. Its ready comes straight from a flop, because a one-candidate skid register in front of the
match stage takes the candidate whenever that stage is held, so the FIFO's pop never waits on the update stage's
decisions. Swept entries stay in place, marked as closing, until the drain takes them out one per clock in index
order, either to the carry store (a RAM behind ``mfb_ram_sp``) or to top-K as candidate records. The open set's carry
count is a register of its own, a copy of its beam's count, so that the drain's decision and the carry store's
address start from flops, and the address is chosen by the state, because reloads only happen while a set opens.

Extent window
  The specification gives every entry a time extent per trial, but a candidate of trial t only looks at trials t - 1,
  t and t + 1, and candidates arrive in trial order. So every entry keeps just three extent slots, for the trials
  around the current one, and all entries share that window. A start event moves the window up by the trial step
  (slot t + 1 becomes slot t, and so on), and every slot that falls off simply disappears. Members of the current set
  only ever land in the middle slot. The upper slot is there for recorded members of carried entries, which can lie
  one trial ahead. Because the window is shared, an update is a plain slot-by-slot union and no entry needs its own
  frontier trial. The sweep and the early close use a separate last-trial field.

Relative times
  Every candidate of a block set is stamped from the set's index I (interface specification, Time of arrival), so
  its integer time x stays within a fixed distance of I. The earliest stamp has offset -1, fraction -8 and the
  largest group delay (511 sixteenths) at the deepest level, and the latest lies on the block's last raw sample:

  ``-ceil((527 * 2^(levels - 1) + 8) / 16) <= x - I <= block - 1``

  That is -1,055 to 1,023 in the large build and -264 to 255 in the small one. The table therefore keeps times as
  signed offsets from the set's index, ``MFB_REL_W`` bits wide (12 bits large, 10 small), computed as the low bits of
  ``x - I`` when the candidate enters the match stage. The checker asserts the bound there
  (``relative_time_bounded`` in ``mfb_clus_checker``), and the unit testbench only sends stamps inside it.

  A window slot does not hold its extent [lo, hi] but the link bounds lo - D and hi + D, clamped to one step outside
  the offsets of a set (-1,056 to 1,024 in the large build). A candidate links the slot when its offset lies between
  the two bounds, so the match is 384 compares of 12 bits instead of 768 subtracts of 32 bits. The clamp changes no
  test, because no candidate offset lies outside the range, and the union of two slots is still the smaller lower
  bound and the larger upper bound. For example, with D = 16 in the large build a member at offset 1,020 gives the
  bounds 1,004 and 1,024 (1,036 clamped), and a candidate at 1,023 links it. The near extent and the member log keep
  plain offsets, because the next set may have another D. The entry's lowest and highest member times, which give
  the record's span and the carry test, stay 32-bit times.

  Recorded members come back in the beam's next set, whose index may lie anywhere. When a set opens, the trace logic
  forms the beam's previous index less the new one as a signed 32-bit difference, subtracts and adds the new D, and
  adds the results to the offsets of every word it delivers before the clamp. If the two sets lie close enough for a
  link, this is exactly the difference that the specification's modulo 2^32 rule takes. If they lie further apart
  (by more than D plus the width of the range, 2,078 raw samples in the large build), including differences near 2^31
  where that rule's signs turn over, the specification lets no candidate link an old extent, since an extent of one
  set is no wider than the range, and the clamped bounds lie wholly above or below every candidate, so nothing links
  here either. Old and new times meet in one extent only after such a link, so a union never needs the wrapped order.

Serial fold
  A candidate that links n entries merges them into the lowest one. Instead of a merge tree, the update stage folds
  the linked entries one per clock, from the highest index down, into an accumulator that starts as the candidate's
  own entry, and the last (lowest) entry is combined with the accumulator on the normal single-link write. So a single
  link costs nothing extra and every further entry costs one clock. The freed entries stay valid until that write, so
  the forwarding into the next match sees the table as it was and needs no change. Folding in that order also keeps
  the lower index on a tie of best members, as the specification's merge into the lowest index does. One 64-way entry
  multiplexer and one union block serve both the fold and the single-link write. The select of that multiplexer is a
  register holding the next entry to fold, so no priority encoder sits in front of it and a fold still takes one
  clock. After each fold it is loaded with the highest entry left. As a candidate enters the update stage it is loaded
  with the highest linked entry, found among the plainly linked entries in parallel with the forwarded link, which
  arrives last and decides only whether the pending target beats them. The match only hands on its result while the
  pending update commits, and its target is then either the one linked entry left or a free entry that nothing links
  plainly. Masking the pending linked set is therefore enough to keep the target's stale match out, and the bits above
  the target come straight from flops. Whether the update links anything is a flop of its own, loaded with the link
  vector, because it selects between the linked and the free target for all 64 entries.

Recorded members
  Every entry that is not carried keeps one word of the member log (a RAM behind ``mfb_ram_sp``) for each trial in
  which it has members within reach of the next block. The entry holds the extent of those members and the word's
  address for the current trial, and each update that extends them rewrites the word. The first such member of a
  trial takes the next free address. When two entries that both hold a word of the current trial merge, the lower one's
  word is kept and the other is dropped, which sets the dropped word's bit in a flop vector of one bit per word.

  The owners of the words are kept in RAM as a forest whose links point to lower addresses. An entry is named by the
  address of the first log word it ever took, which a small table of 64 names in flops keeps per table index. Every
  log write also writes the word's owner into a second RAM (``u_owner``), and that owner is the writing entry's name,
  so the word that starts a name points at itself and is a root. When a fold joins two named entries, the merged entry
  keeps the lower name, and the higher name's word is pointed at it, in the same RAM. A log write and a fold never come
  in the same clock, so one port serves both. When the drain decides the fate of an entry that has a name, the name is
  cleared from its index, and if the entry went into the carry store at slot c the name is written into a register of
  slot c. A drained index is held (marked parked) until its fate has been applied, so a new entry at the same index
  never meets an old entry's name.

  For example, entry 5 takes word 3 (name 3) and entry 9 later takes word 7 (name 7). A candidate links both, so 9
  folds into 5, word 7 is pointed at 3, and entry 5 writes word 8 with owner 3. If entry 5 then goes to carry slot 2,
  words 3, 7 and 8 all resolve to slot 2.

  At the close of a block set that carried anything, one pass over the log in address order finds each word's fate
  and copies the carried words into the beam's region of the trace RAM (carry slot, trial and extent per word, behind
  ``mfb_ram_sp``), and the number of words copied is kept per beam in flops. A root takes its fate from the 64 slot
  registers, compared in parallel. Any other word points to a lower address, whose fate the pass has already written
  into a third RAM (``u_fate``), so it reads that and writes its own. Each word needs that read and write on top of its
  own read, so words are issued every other clock, and a copy of n words takes 2n clocks. At the close of a
  large-build set that carried something, that is at most 2,048 clocks, and the set's list and triggers wait for it. A new word is only ever taken for the current trial, so each region is in trial order. When
  the log is full, the entry is marked incomplete instead, and the sweep closes it forced if it would have been
  carried.

  Members are recorded with the reach of the deepest level rather than their own, because a candidate links through
  the entry's whole level range. A member at level l can be linked by a next-block candidate two levels deeper when the
  entry also holds level l + 1, and that candidate reaches twice as far back.

Trace delivery
  When a block set opens, its carried entries are loaded into indices 0 upwards and a second set of 64 tags, one per
  carry slot, maps each slot to the table index that now holds it. These tags are renamed in parallel by folds and
  cleared when the entry closes. After each start event the sequencer reads the beam's trace region in order,
  up to the beam's word count, until it meets a word beyond the new trial plus one. Each word is unioned into the
  window slot of its trial in the entry that its slot maps to, and words behind the window are dropped. A word costs
  two clocks, and each word is read once per block set. The table reads the slot in the clock the word arrives and
  writes the union in the next, which keeps the 64-way read apart from the entry's write enable. The two clocks a word
  leave room for that, and the write counts as table work, so a start event waits for it.

Sizes
  The log holds one word per trial of a beam (1,024 in the large build, 256 in the small one), so a single cluster
  across every trial still fits. Its words are 34 bits wide (30 in the small build), a trial and two offsets. The
  owner and fate RAMs add 10 and 7 bits per word (8 and 7 in the small build), and the dropped bit stays in flops.
  Each beam's trace region has as many words of 40 bits
  (36 in the small build), about 328 kbit of RAM in the large build, which is the largest cost of this scheme.

Beside its best member every entry keeps a tau holder (tau class, S/N, level, tau state and ``tau8``, 35 bits), and
a join or a fold takes the best holder by class, then S/N, on the same compare path that picks the best member. The
class is a function of the level and tau state, so the event bundle does not carry it. The holder travels through
the carry store with the entry, and the record's tau fields come from it. We need it because a scattered pulse is
usually reported best one level finer than it was injected at, where the bank's largest tau state is an octave too
short, while the pulse's own level or the one above it sees the same tau inside its grid at a few percent lower S/N.
Preferring an estimate bounded on both sides over a higher S/N fixes most of those cases without keeping per-level
state in the table.

Top-K
~~~~~

``mfb_topk`` writes the closed clusters of a block set into a record store and collects them in groups of K. Each
full group is sorted by the K-input bitonic sorter and merged with the kept list by the top-half bitonic merger. Only
the S/N, a short rank and the store slot travel through the networks. The list-header template closes the set, the
partial group is padded and merged, and the header and the kept records go out in order. ``topk_idle`` is high
whenever the unit waits in its collect state with no list record on its output, even while it holds clusters of the
open set. Those clusters can only go out with the set's header template, which at a disable comes from the flush, so
counting them as busy would stop the drain from ever reaching the flush.

Ties in S/N go to the cluster that closed first, and we get that order without counting closes. Every kept cluster
closed before every cluster of the new group, and among equal S/N each list is already in closing order by position.
So a kept entry ranks by its position with a top bit set and a group entry by its position with the top bit clear,
and the merged list is again in closing order among equal S/N. The rank is log2(K) + 1 bits wide and is rebuilt from
the positions at every merge, so it is never stored.

Both networks are folded. A group enters the networks only after the previous merge has finished, because the store
slots that the merge frees are needed for the next group, so a pipelined network would hold one set at a time anyway.
Each network keeps one register of K elements and a single level of K/2 comparators (``mfb_bitonic_level``), whose
inputs are picked by a one-hot span select from the valid pipeline. The sorter and the merger take as many clocks as
they have levels (10 and 5 in the large build), the same as the pipelines they replace.

Coincidence
~~~~~~~~~~~

``mfb_coin`` sits between top-K and the ring writer. With ``COIN_CTRL.mode`` off the arriving beats go straight into
the emitter's two-entry output queue, whose ready comes from flops, so lists leave unchanged one clock later and the
rest of the unit stays idle. The mode is registered inside the unit, because it only changes while idle, and every
output is driven from a flop.

In the flag and drop modes an arriving list goes through four steps, one list at a time: intake into the compare
registers, the compare pass against the key store, the end of the pass (key store upkeep, triggers, latest index)
and judgement, and finally the move into the record store. Judged lists leave from the record store through the
emitter, which runs on its own beside all of this.

=================== ====================================== ================================================
store               contents                               size (small / large build)
=================== ====================================== ================================================
compare registers   header, up to K records and their      1 + 4 / 1 + 16 records of 256 bits, in flops
                    masks
key store           one key per record of earlier lists:   32 / 512 keys of 128 bits (``mfb_ram_1r1w``)
                    beam, set index, ``toa[35:4]``, lowest
                    and highest member trial, mask
record store        waiting lists, header first            20 / 272 records of 256 bits (``mfb_ram_1r1w``)
mask store          judged mask and flag of each record,   20 / 272 words of 9 bits (``mfb_ram_1r1w``)
                    at the record's own slot
list queue          per stored list: record slot, count,   8 / 32 entries in flops
                    first key, set index, beam, flagged
                    count, partial bit
latest indices      per beam: last set index and a valid   2 / 8 entries of 64 bits
                    bit
=================== ====================================== ================================================

The key store is a FIFO in arrival order with a head pointer and a count, and its size is a power of two, so its
pointers wrap by themselves. The record and mask stores are instantiated 32 and 512 deep, the next power of two,
because synthesis refuses a read address that can pass the end of the array. Only the first 20 or 272 slots are
used, so in the large build each of the two stores carries three rows of register file macros that are never
written. The key layout is in ``mfb_coin_key.vh``. The record store is a ring of its own size with a tail pointer
and a count of the slots in use, and each list queue entry records where its list starts. The list queue has three
pointers: the head (next list to emit), the judge pointer (oldest list not yet judged) and the tail. Two counts, of
the waiting (not yet judged) lists and of their records, decide the forced judgements, and the count of all stored
lists and records decides the physical room.

Intake
  ``topk_lst_ready`` is a flop that drops in the clock after the last beat of a list is taken and rises again when
  that list has been written into the record store. The header and the records go into the compare registers, and
  the records' masks start at zero. A list never waits in top-K for store room while the compare registers are free.

Compare pass
  The pass reads the key store from the oldest key to the newest, one key a clock, and ``mfb_coin_pass`` compares
  each key with every held record at once. Its five stages keep one 32-bit add or compare in each:

  1. the key is registered off the RAM;
  2. low halves of Pk - Pn, Pn - Pk and Pk + ``MFB_BLOCK``, equality of the high halves of Pk and Pn, and of Pk's
     high half with Pn's plus and minus one, the 32-bit time difference of every record, and the key's highest trial
     plus 2 ``COIN_TRIAL``;
  3. the borrows of the low halves pick which high-half test applies, the high half of the expiry bound takes its
     carry, and the time window (two signed compares against ``COIN_TIME`` and its negation) and the two trial tests
     of every record are made, with the low halves of the expiry compares;
  4. the set-index window and the high halves of the expiry compares;
  5. the key's expiry (every other active beam's latest index above Pk + ``MFB_BLOCK``, wrapping at 64 bits), the
     hit vector, and the key with the new beam ORed into its mask, which goes back into the store in the next clock.

  The high halves of the two index differences are never formed. The window only asks whether a difference is below
  2^32, which holds when the high halves are equal and the low half did not borrow, or when they are one apart in the
  right direction and it did. Keys of the arriving beam and expired keys give no hit. The hit vector ORs the key's
  beam into the held masks. The key goes back whole, because the RAM has no write mask, when it had a hit or has just
  expired. An expired key is marked in the store and takes part in no later pass, so its mask stays as it was even if
  a beam's latest index goes down again. Each key is read and written once in a pass, and no other access to the key
  store runs during a pass, so the read-modify-write stream needs no forwarding. A pass takes one clock per stored
  key plus about eight clocks to empty the pipeline. While the keys stream through, the unit also counts the run of
  expired keys at the oldest end.

End of the pass
  Two clocks of upkeep follow. The expired run at the oldest end is freed, but never past the first key of the
  oldest waiting list. We clamp it because an empty waiting list can sit in front of a later waiting list whose keys
  have expired, and the judge still has to read those keys. Then the oldest keys are evicted until the new list's
  keys fit, and the new keys are appended one a clock with the masks the pass gave them. The list's triggers leave
  on ``coin_trg_*`` in the same clocks, one per record, with the veto taken from the mask at that point. Only after
  the last key write does the beam's latest index take the list's set index. That clock is the pass end that the
  checker watches.

Judgement
  The judge looks at the oldest waiting list. It loads the list's set index and beam from the list queue, compares
  the index with every beam's latest index (low and high halves in one clock, the rule in the next), and judges the
  list when the rule holds, when ``regs_coin_drain`` is high, or when the list now in the compare registers would
  not fit beside the waiting lists (records or list count). A judgement reads the list's keys from the key store,
  writes each mask with its interference flag into the mask store, counts the flags, and then writes the flagged
  count and the partial bit into the list queue and pulses the counters. The loop repeats with the next waiting list
  until one is left waiting. With the drain high the FSM also runs this loop from idle, so lists that were waiting
  when the drain rose are judged in arrival order.

Store and emit
  After the judge loop the new list waits until the record store has room for its 1 + n records and the list queue
  has a free entry, then it is written header first, one record a clock, and the compare registers are released.
  The judge loop runs once more, which judges the new list at once when its rule already holds (a single active
  beam, the last beam of a period, or the drain). ``mfb_coin_emit`` reads the oldest judged list from the record
  store and the mask store together and fills in the coincidence fields. The header gets the kept count, the partial
  bit and the flagged and removed counts, and each record its mask and flag. In the drop mode a flagged record is
  read but not queued, and ``last`` goes on the header of a list left with no record. The emitter has a two-entry
  output queue and issues a read only while the queue and the read in flight leave room, so it sends about one
  record every two clocks, which is as fast as the ring writer takes them. The list's slots are given back as soon
  as its last read is issued.

For example, take two active beams with K = 4 and an empty key store. List (0, P) arrives with two records and runs
an empty pass, appends two keys and sets beam 0's latest index to P. Its rule needs beam 1 at P or above, so it waits
in the record store. List (1, P) then runs a pass over the two keys, and a coinciding pair sets bit 1 in the stored
key and bit 0 in the held record. After its pass beam 1's latest index is P, so the judge takes (0, P) with the key's
final mask, and then (1, P) right after it has entered the record store. Both lists leave in that order.

Ring writer and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

``mfb_out`` takes a list one record at a time. The header decides whether the whole list fits in the ring. If it
does, every record is written as its own two-beat burst and the head advances once the last write response is back.
Records at or above the trigger threshold are queued as triggers whether or not the list fits, and a full trigger
queue drops them, so neither output can hold up the other. The registers are three modules side by side in the top
level. ``mfb_regs`` is the AXI4-Lite slave with the configuration, the threshold banks and the coefficient window,
``mfb_regs_ctrl`` keeps the bank swaps, the drain after the enable is cleared and the interrupt status, and
``mfb_regs_count`` holds the counters, which ``mfb_regs`` reads through an index. Reads take three
clocks so that a coefficient read can pass through the filter bank's registered read port. Writes are checked in one
clock and committed in the next, and a swap stays pending while any block set that opened on the old bank has not yet
had its list sent. The ingest reports every block set it opens on ``ingest_bset_start`` together with the bank it gave
the set (``ingest_bset_bank``), and shows on ``ingest_bank_next`` the bank it gives new sets. Both change on the same
clock edge. The register file counts the open sets of each bank from these reports and settles a swap only once
``ingest_bank_next`` shows the new bank and no set of the old bank is open or being reported, so neither unit relies
on the other's pipeline depth. After the enable is cleared, the flush and the idle status wait until every unit has reported idle
for four clocks in a row, so a unit that is idle for a clock between two handovers does not start the flush. The
flush also waits for ``regs_coin_drain``, so that every list it produces reaches ``mfb_coin`` after the drain point
and is judged right after its own pass.

The coincidence registers (``COIN_CTRL``, ``COIN_TIME``, ``COIN_TRIAL`` and ``COIN_BEAMS``) sit in ``mfb_regs`` beside
the other registers that only change while idle, and their four counters follow the others in ``mfb_regs_count``. The
drain keeps a second settle count, started when the drain begins, over the units ahead of ``mfb_coin`` alone and raises
``regs_coin_drain`` from it. It cannot wait for the whole block to settle as the flush does, because ``mfb_coin`` holds
its unjudged lists until it sees the drain.
