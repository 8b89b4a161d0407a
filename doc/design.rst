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
                                       template outputs ``y`` and their group delays ``gd``; ``sel``: ``y``,
                                       ``gd``, ``best`` and ``best_k``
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
records in order) to ``mfb_out`` on ``topk_lst_*``. ``mfb_out`` writes the list to the ring, sends triggers, and
pulses ``out_set_done`` with the list's bank for every list that is not a flush list, which lets ``mfb_regs`` finish
a pending bank swap.

Counters
~~~~~~~~

Units report events on ``U_cnt_*`` pulses (or small amounts for ``ingest_cnt_missing``, ``topk_cnt_discard`` and
``out_cnt_cand_drop``). ``mfb_regs`` holds every counter.
