Murray-MFB interface specification
==================================

Murray-MFB takes blocks of dedispersed samples on a 64-bit AXI4-Stream, keeps the state of every series in external
memory, and returns one sorted candidate list per beam and block set on an AXI4 memory ring, with the brightest
candidates repeated as triggers on a second stream. This document gives everything that can be seen at the ports and
registers. A model built from it alone must reproduce every list record, trigger and counter bit for bit.

Both builds share one source tree and have the same ports and formats. They differ in the sizes below.

============================== ========== ========
size                           large      small
============================== ========== ========
beams (``MFB_BEAMS``)          8          2
trials per beam                1,024      16
block length in raw samples    1,024      256
levels                         6          4
templates                      8          4
taps                           32         16
tau states (level samples)     0, 1, 2, 4 0, 2
kept clusters per list (K)     16         4
open clusters                  64         64
carried clusters per beam      64         64
log words per block set        1,024      256
============================== ========== ========

Template k has width ``w = k & 1`` (FWHM 1 or 1.41 level samples) and tau state ``s = k >> 1``, so templates 0 and 1
are the unscattered ones.

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is active low and asynchronous, and it is also the ARESETn of all five
bus interfaces.

=================== ========= ==============================================================================
port group          direction description
=================== ========= ==============================================================================
``clk``             in        the single clock (384 MHz target)
``rst_n``           in        active-low asynchronous reset
``s_axis_*``        in        series blocks: ``tdata[63:0]``, ``tuser[15:0]``, ``tvalid``, ``tlast``, ``tready``
``m_axi_ctx_*``     out       AXI4 master, 128-bit data, 64-bit address, all five channels, ID width
                              ``AXI_ID_W`` (parameter, default 4)
``m_axi_ring_*``    out       AXI4 master, 128-bit data, 64-bit address, write channels only
``m_axis_trig_*``   out       triggers: ``tdata[63:0]``, ``tvalid``, ``tlast``, ``tready``
``s_axil_*``        in        AXI4-Lite slave, 12-bit address, 32-bit data
``irq``             out       level interrupt, high while any enabled status bit is set
=================== ========= ==============================================================================

The AXI masters use INCR bursts of 16-byte beats (``arsize``/``awsize`` = 4) with all byte strobes set, one ID value
(zero), and never cross a 4 KB boundary. The cache, protection, QoS and lock signals are not present and should be
tied to their defaults by the integrator.

Reset
~~~~~

While ``rst_n`` is low and at the first two rising clock edges after it rises, every ``ready`` and ``valid`` output
is low, so no port
accepts a transfer and no AXI request is issued. Reset returns every register to its reset value, clears every
counter, both coefficient banks, the open clusters and the carry store, and abandons any transaction in flight.
Because ``rst_n`` is the ARESETn of the buses, the interconnect and the memories behind the masters must be reset
with the block. A context record whose writeback was cut by the reset is detected as torn and treated as absent.
There is only one clock domain, so there is no partial reset.

Input stream
------------

A block is one header beat followed by ``block/4`` data beats. ``tuser[0]`` marks the header beat.

============ ===================================================================================
beat         content
============ ===================================================================================
header       ``tdata`` is the 64-bit sample index of the block's first raw sample.
             ``tuser[3:1]`` beam, ``tuser[13:4]`` trial, ``tuser[14]`` first block after a restart
             of the dedisperser, ``tuser[15]`` reserved (ignored). ``tlast`` is ignored.
data         four 16-bit signed samples, sample ``4n`` in ``tdata[15:0]`` up to sample ``4n+3`` in
             ``tdata[63:48]``. ``tuser[15:1]`` is ignored. ``tlast`` marks the last data beat.
============ ===================================================================================

A series is one (beam, trial) pair, numbered ``series = beam * trials_max + trial`` where ``trials_max`` is the
build's trial count.

Framing
~~~~~~~

A header beat always ends the current block and starts a new one, and none of the cases below ever stalls the stream.

* A block whose header names a beam at or above ``ACTIVE.beams`` or a trial at or above ``ACTIVE.trials`` is
  discarded with its data beats and counted in ``CNT_RANGE``. It does not touch the block-set state. Only a header
  beat ends the discard, so data beats of the block that arrive after a flush (see Control) are discarded too and
  not counted again.
* A block that ends before ``block/4`` data beats (by a ``tlast`` on an earlier data beat, or by the next header) is
  short. It is counted in ``CNT_SHORT`` and completed with zero samples, which are marked as padding (see the
  normalizer). Its series' next block is then a gap.
* Data beats after the ``block/4``-th and before the next header are discarded, and the block is counted once in
  ``CNT_LONG``. Data beats after a short block that ended by ``tlast`` count as a stray run. Data beats with no accepted block in progress (after reset or after a complete block) are discarded
  and each run of them is counted once in ``CNT_LONG``. The data beats of a range-discarded block are not counted
  again.
* ``tlast`` on the last data beat is expected but not required.

Block sets
~~~~~~~~~~

The dedisperser sends, for each beam and block period, the beam's active trials in ascending order starting at
trial 0, with nothing from another beam in between. This is a block set. Its index is the sample index of its first
header, and every block of the set carries that same index.

The ingest keeps the open block set (beam, index, last trial). An accepted header with beam ``b``, trial ``t`` and
index ``i`` continues the open set when ``b`` is the open beam, ``t`` is above the last trial and ``i`` equals the
set's index. A jump over trials (``t`` above the last trial plus one) keeps the set open and adds the skipped trials
to ``CNT_MISSING``. Any other header closes the open set, counts one order error in ``CNT_ORDER`` and adds the open
set's remaining trials up to ``ACTIVE.trials - 1`` to ``CNT_MISSING``. A header that opens a set at a trial above 0
counts one order error and adds ``t`` missing trials. A header counts at most one order error, and the set it opens
is flagged ``break`` when it counted one.
A set whose last trial ``ACTIVE.trials - 1`` has arrived closes after that block. When the stream stops, an open set
that has not reached its last trial is closed by the flush described under Control.

Block sets of different beams may follow each other in any order. ``ACTIVE`` may only be changed while the block is
idle.

Slot order
~~~~~~~~~~

Level 0 is the raw samples. Level L sample p is the sum of level L-1 samples 2p and 2p+1, which is the exact integer
sum of raw samples ``p * 2^L`` to ``(p + 1) * 2^L - 1``, held in ``16 + L`` bits. A level sample is padding when any of
its raw samples is. The block is processed in post-order: raw sample j, then, for L = 1 upwards while
``(j + 1)`` is a multiple of ``2^L``, level L sample ``(j + 1) / 2^L - 1``. A series-block is 2,016 slots in the large
build and 480 in the small one. Candidates leave the peak detector in the order of the slot that confirms them (see
Peaks), and that order is visible in the clustering.

Numeric formats
---------------

================================ ====== ====== ==============================================================
quantity                         bits   frac   notes
================================ ====== ====== ==============================================================
raw sample                       16     0      signed
level L sample                   16+L   0      signed
baseline B, sigma S              32     4      B signed, S unsigned, level-sample units
reciprocal R                     25     \-     ``floor(2^24 / S)``
normalized sample                16     8      signed, saturating
coefficient                      12     11     signed
group delay gd                   9      4      unsigned, level samples
filter output, S/N               20     8      signed, saturating
time fraction                    5      4      signed, -8 to 8 sixteenths of a level sample
time of arrival (ToA)            68     4      unsigned, raw samples, wraps modulo 2^68
tau estimate ``tau8``            8      3      signed, log2 of tau in raw samples
================================ ====== ====== ==============================================================

``>>>`` below is an arithmetic shift right (floor), ``sat_n`` clamps to the n-bit signed range, and all arithmetic is
exact unless a width is given.

Continuity
----------

Each series' context record holds the expected index of its next block and a continuity bit. When the record of a
new block is loaded the block gets one verdict:

* seed, when the record is absent (see Context records) or the header has the first-block flag;
* gap, when the continuity bit is clear or the expected index differs from the header's index;
* continuous otherwise.

A gap is counted in ``CNT_GAP``, raises ``IRQ_STATUS.gap``, clears the filter history and the peak look-back, and keeps
the normalizer statistics. Every candidate stamped by a gap block's header carries the gap flag, and so does its list. A seed
block replaces the statistics, outputs zero normalized samples and emits no candidate. After the block the record
holds ``index + block`` as the expected index, and its continuity bit is set unless the block was short.

Normalizer
----------

For every series and level the record holds the baseline B, sigma S and reciprocal R left by the previous block.
The block's threshold bank gives the clip factor ``k`` (``CLIPK``), the smoothing shift ``a`` (``SHIFT``) and the
floor ``F = max(FLOOR, 1)``.

Scaling
~~~~~~~

Level sample x of a block that is not a seed block becomes

``y = sat_16((((x << 4) - B) * R) >>> 16)``

and a padding sample becomes 0. Every sample of a seed block becomes 0. The current block is always scaled by the
statistics that were loaded with it, so nothing is buffered.

Statistics
~~~~~~~~~~

The level's ``N_L = block >> L`` samples give 32 strided samples ``x_i`` at positions ``i * N_L / 32``, and
``X_i = x_i << 4``. In a block that is not a seed block, the clip limits are ``lo = B - k * S`` and ``hi = B + k * S``.
With ``n_hi`` the number of ``X_i > hi`` and ``n_lo`` the number of ``X_i < lo``, the sort input is
``c_i = min(max(X_i, lo), hi)``, except that ``c_i = X_i`` when ``k = 0``, when ``n_hi > 16`` or ``n_lo > 16`` (so a
baseline step is followed rather than clipped away), and in a seed block.

``c`` sorted ascending gives ``s_0`` to ``s_31``, and the median is ``m = (s_15 + s_16) >>> 1``. The deviations
``e_i = |c_i - m|`` sorted ascending give ``u_0`` to ``u_31``, ``MAD = (u_15 + u_16) >> 1``, and
``sigma = (MAD * 1518) >> 10``, which is 1.4826 times the MAD.

The update is

* seed block: ``B' = m`` and ``S' = max(sigma, F)``;
* otherwise: ``B' = B + ((m - B) >>> a)`` and ``S' = max(S + ((sigma - S) >>> a), F)``, with the differences signed;

and ``R' = floor(2^24 / S')``. A short block keeps the loaded B, S and R, except that a short seed block stores
``B' = 0``, ``S' = F`` and its reciprocal. The new values are written back with the record and first used by the
series' next block.

Filter bank
-----------

Coefficient bank b holds 12-bit coefficients ``c_raw[k][j]`` for template k and tap j, and a group delay ``gd[k]``.
For the unscattered templates (k = 0, 1) the filter uses ``c[j] = c_raw[j]`` for ``j < taps/2``,
``c[j] = c_raw[taps - 2 - j]`` for ``taps/2 <= j <= taps - 2`` and ``c[taps - 1] = 0``, so their upper taps are ignored.
The other templates use ``c = c_raw``.

Every level of every series has a history of the previous ``taps - 1`` normalized samples. With ``x[t]`` the current
normalized sample and ``x[t - j]`` the earlier ones, template k gives

``y_k[t] = sat_20((sum over j of c[k][j] * x[t - j]) >>> 11)``

which is S/N in Q8. The history runs on across blocks. It is cleared to zero at the start of a gap or seed block, and
the bank used is the block set's bank. The selected value is ``S[t] = max_k y_k[t]``, and the winning template is the
lowest k that reaches it.

Peaks
-----

Each level of a series is a sequence of selected values that runs on across continuous blocks. The sequence restarts
at a gap block, at a seed block and at the block after a seed block. Level sample n is a peak when samples n - 1 and
n + 1 belong to the same run, ``S[n-1] < S[n] >= S[n+1]``, ``S[n]`` is above (strictly greater than) the detection
threshold ``DET`` of sample n's own block set, and sample n is not in a seed block. The peak is confirmed by the slot
of sample n + 1. When n is the last sample of a block, the confirming slot is the first level-L slot of the next block,
and the peak keeps the threshold verdict and group delay of its own block.

Let k* be the winning template at n. The time fraction is fitted to k*'s own outputs ``a = y_k*[n-1]``, ``b = S[n]``
and ``c = y_k*[n+1]``. With ``num = c - a`` and ``den = 2 (2b - a - c)``, which is never negative, the fraction is 0 if
``den = 0`` and otherwise ``sign(num) * ((q + 1) >> 1)`` with ``q = floor(32 |num| / den)``, so it is rounded to the
nearest sixteenth of a level sample, halves away from zero.

Tau
~~~

The tau estimate of a peak is made from the outputs of every template around it, ``a_k = y_k[n-1]``,
``b_k = y_k[n]`` and ``c_k = y_k[n+1]``, because adjacent tau templates peak a fraction of a sample apart and their
sample values at n alone favour whichever one happens to peak nearest to it. For every template k, with
``num_k = c_k - a_k`` and ``den_k = 2 (2 b_k - a_k - c_k)``, the vertex offset ``d_k`` is 0 if ``den_k <= 0`` and
otherwise ``sign(num_k) * ((q + 1) >> 1)`` with ``q = floor(32 |num_k| / den_k)``, clamped to -16 to 16 sixteenths of a
level sample. The vertex value is

``V_k = 512 b_k + 16 d_k (c_k - a_k) + d_k^2 (a_k + c_k - 2 b_k)``

which is the parabola through the three outputs evaluated at ``d_k / 16``, in units of 1/512 of the output LSB. It
is exact and fits in 32 signed bits. The tau template ``kt`` is the lowest k with the largest ``V_k``, and the tau
state is ``st = kt >> 1``. Note that ``kt`` may differ from k*, which still gives the template, S/N, group delay and
time fraction.

When ``st = 0``, ``tau8 = 0``. Otherwise ``tau8 = 8 (L + log2 tau(st)) + r``, where ``tau(s)`` is the state's tau in
level samples and ``r`` refines it. In the large build, when ``st = 2`` (tau 2, the interior state), ``r`` is the
parabola over the vertex values of the same width for tau 1, 2 and 4 (``V_{kt-2}``, ``V_kt``, ``V_{kt+2}``, as
a, b and c), with ``num = c - a``, ``den = 2 (2b - a - c)``, which is never negative, ``q = floor(16 |num| / den)``
and ``r = sign(num) * ((q + 1) >> 1)``, or ``r = 0`` when ``den = 0``. That is -4 to 4 eighths of an octave. In
every other case ``r = 0``.

The scattered templates answer an unscattered pulse with a second, lower maximum about 13 level samples after the
unscattered one in the large build (5 in the small one), the difference of their group delays, and that maximum is a
peak of its own. To keep it from claiming a tau, every level keeps the S/N of its last peak whose tau template is
unscattered, and its distance in level samples. A peak with ``st > 0`` is shadowed when such a peak lies at most
``taps/2`` level samples before it in the same run and has an S/N at least as high as its own. A shadowed peak
reports ``st = 0`` and ``tau8 = 0``, and it is not recorded as an unscattered peak itself. A restart of the run
forgets the recorded peak.

The tau class of a peak says how far its tau state can be trusted. It is 0 when ``st = 0``. It is 2 when the state
is bounded on both sides, which means that ``st`` has a scattered state below it or L is 0, and that ``st`` has a
state above it or L is the deepest level. Every other scattered peak has class 1. In the large build class 2 is
therefore tau 2 on every level, tau 1 on level 0 and tau 4 on level 5. The small build, with one scattered state,
has no class 2. A class-1 estimate sits at an edge of its level's grid, and the pulse's tau may lie beyond it, because
the same raw-sample tau appears on the neighbouring level inside the grid.

The candidate carries its level L, its offset (n's position in the confirming block, which is -1 when the peak was
confirmed by the next block), the fraction, k*, ``S[n]`` as its S/N, ``gd[k*]`` from n's own bank, ``st``, ``tau8``
and its saturation flag. ``CNT_CAND`` counts every candidate.

Saturation
~~~~~~~~~~

The normalized samples are the only values of the datapath that saturate in ordinary use. Level sums and vertex
values are exact. A normalized sample is saturated when it equals -32,768 or 32,767, the rails of ``sat_16``. The
window of level sample t is the ``taps`` normalized samples ``x[t - taps + 1]`` to ``x[t]`` of its run, history
included, and ``W[t]`` is set when its window holds a saturated sample. A cleared history holds none. A peak at n is
saturated when ``W[n-1]``, ``W[n]`` or ``W[n+1]`` is set, which covers every input of its S/N, time fraction, vertex
values and tau estimate.

A filter output is clamped to 20 bits without a flag, so the flag is complete only while no output of an unsaturated
window can reach that limit. For every template of a loaded bank the sum of the squared coefficients ``c[j]`` must be
at most ``2^30 / taps``, which is ``2^25`` in the large build and ``2^26`` in the small one (8 and 16 times the
``2^22`` of a unit-energy template). A bank of unit-energy templates gives at most ``128 * sqrt(taps)`` sigma, about
724 in the large build. Software that loads a brighter bank must expect clamped outputs with the flag clear (for
example every coefficient ``0x7FF`` and a plateau of 100 sigma gives 524,287 instead of 818,800).

A bright pulse reaches a rail first on a level above its own, where its bins are summed. An unscattered pulse does so
one level up, and a pulse of tau state s (tau = ``taus[s]`` level samples) ``1 + log2(tau)`` levels up, or on the
deepest level when there are fewer levels above it. The tables give, for a noise-free pulse matched to template k at
level L and its worst of 32 sub-sample arrival phases, the injected S/N (the ideal matched-filter S/N at level L) at
which a normalized sample first reaches a rail on any level. The last column gives the lowest reported S/N over the
levels at that edge, the largest float output of any template on any level, which is what the candidate carries.
The tests in ``test_saturation.py`` compute both and print them.

====== ===== ===== ===== ===== ===== ===== ========
large  L = 0 1     2     3     4     5     reported
====== ===== ===== ===== ===== ===== ===== ========
k = 0  128.0 128.0 128.0 128.0 128.0 131.1 125.3
k = 1  128.7 128.7 128.7 128.7 128.7 141.1 127.0
k = 2  134.7 134.7 134.7 134.7 134.7 152.2 134.7
k = 3  137.6 137.6 137.6 137.6 137.6 163.9 137.6
k = 4  137.4 137.4 137.4 137.4 155.9 177.6 137.4
k = 5  136.9 136.9 136.9 136.9 160.0 188.8 136.3
k = 6  141.8 141.8 141.8 146.5 174.7 220.6 140.9
k = 7  141.1 141.1 141.1 147.1 176.4 230.4 139.3
====== ===== ===== ===== ===== ===== ===== ========

====== ===== ===== ===== ===== ========
small  L = 0 1     2     3     reported
====== ===== ===== ===== ===== ========
k = 0  128.0 128.0 128.0 131.1 125.3
k = 1  128.7 128.7 128.7 141.1 127.0
k = 2  137.4 137.4 155.9 177.6 137.4
k = 3  136.9 136.9 160.0 188.8 136.2
====== ===== ===== ===== ===== ========

So a noise-free pulse of injected S/N below 128 never saturates, and a flagged cluster can report as little as 125.
With noise the edge moves further, because the normalizer estimates sigma over one block, and ``test_tau_study``
finds two flagged clusters in the band S/N 50 to 128 of the small build. The tau target is therefore scored on unflagged
clusters only, in the bands up to S/N 128.

Time of arrival
---------------

With I the header index of the block in which the candidate was confirmed, the time of arrival in sixteenths of a raw
sample is

``toa = (I << 4) + (((16 * offset) + frac) << L) - G``, with ``G = (gd << L) - 8 (2^L - 1)``

modulo 2^68. The second term of G moves the stamp from a level sample's first raw sample to its centre. Time comes
only from block headers. The integer time used by the clustering is ``toa[35:4]`` as a 32-bit number, and time
differences are taken modulo 2^32 as signed numbers.

Clustering
----------

Candidates are clustered per beam and block set in the order in which they were confirmed. Each series-block also
produces a start event before its first candidate and an end event after its last one. The table holds up to 64 open
clusters at indices 0 to 63.

An entry holds its best member (by the member key below), its tau holder (see Tau holder), its member count (saturating
at 65,535), the lowest and highest member trial, the lowest and highest member level, the lowest and highest member
integer time, its last trial
and its time extent at each trial. The extent of an entry at trial s is the smallest time interval that contains every
member at trial s that joined it in the current block set, and every recorded member at trial s that it brought from
the previous block set (see Closing and carrying). A trial with neither has no extent. The last trial is the
highest trial of either kind of member. Here, as everywhere in the clustering (lowest and highest times, extents and
their unions), one time is earlier than another when their difference modulo 2^32 is negative as a signed 32-bit
number.

Link rule
~~~~~~~~~

With ``D = LINK`` raw samples from the set's threshold bank, a candidate with trial t, level l and integer time x links
to an entry when l is within one of the entry's level range and the entry has an extent ``[lo, hi]`` at trial t - 1,
t or t + 1 with ``x - lo >= -D`` and ``x - hi <= D``. This is the only way to link, for open and carried entries alike.
A carried entry has no box, so a candidate inside its trial and time range links to it only near one of its recorded
members.

A candidate that links no entry opens a new one at the lowest free index. When none is free, the entry with the
lowest last trial (lowest index on a tie) is first closed early, flagged ``forced`` and counted in ``CNT_EARLY``. A
candidate that links one or more entries merges them all into the lowest-index one and joins it. The result takes
the best of all best members and the candidate, the sum of the counts plus one, the union of the ranges, the union of
the extents trial by trial, and the highest last trial. It is carried when any merged entry was carried and
incomplete when any was incomplete, and it keeps the recorded members of all of them. The others are freed. The
result does not depend on the order in which the entries are combined. A candidate that links a single entry joins it
by the same rule, and a new entry holds the candidate alone.

For example, with ``D = 16`` a carried entry whose recorded members are at trial 4, time 1000, and trial 5, time
1010, and whose trial range is 2 to 9 and time range 900 to 1100, links a candidate at trial 6, time 1020, but not
one at trial 6, time 950 or one at trial 8, time 1010 (all at a level within its level range).

Tau holder
~~~~~~~~~~

The tau holder of an entry is the tau class, S/N, level, tau state ``st`` and ``tau8`` of one of its members. A new
entry takes its candidate's. A join or merge keeps the best of the merged entries' holders and the candidate's, where
a higher class wins, then a higher S/N, then a lower ``tau8`` (signed), then a lower tau state, then a lower level.
Holders equal in all five are identical. A carried entry keeps its holder, and the candidate record reports the
holder's level, tau state and ``tau8``, while every other field comes from the best member.

Every entry also keeps a saturation flag. A new entry takes its candidate's, a join or merge takes the OR of the
merged entries' flags and the candidate's, and a carried entry keeps its flag. The record's flag is therefore set
when any member of the cluster was saturated.

The holder exists because the best member by S/N often sits one level finer than the pulse's own, where a wider
pulse gains from finer bins, and there the pulse's tau can be twice the largest tau of the bank. The same tau sits
inside the grid on the pulse's own level or the one above it, at a slightly lower S/N, so a bounded estimate is
preferred over a larger S/N. A cluster reports ``st = 0`` only when none of its members kept a scattered estimate.
Shadowing removes an unscattered pulse's second maximum on its own level, but a finer level, where the pulse is
wider than both unscattered templates, often still prefers a scattered template, so many bright unscattered pulses
are reported with a small tau. Letting the best member decide whether a pulse is scattered would report tau 0 more
often, but it would lose most scattered pulses at levels 0 and 1, whose best member is usually an unscattered
template one level coarser.

Closing and carrying
~~~~~~~~~~~~~~~~~~~~

The block end is the set's index plus the block length (low 32 bits). An entry is near the block end when
``block_end - time_hi <= D + ((taps - 1) << min(level_hi + 1, levels - 1))`` as a signed 32-bit difference, with its
highest member time and level. A candidate at integer time x is within reach of the next block when
``block_end - x <= D + ((taps - 1) << (levels - 1))``, which is the reach of the next block's deepest level. Both
tests assume that no group delay exceeds ``taps - 1`` level samples.

A candidate within reach is recorded (its trial and time are kept with its entry) when the entry that it opens or
joins is not carried after the update. A candidate that joins a carried entry is never recorded, because that entry
cannot be carried again. Records are kept as log words, one per entry and trial. A recorded candidate takes a new
word when none of the entries that it merges holds a word of its trial, and a block set takes at most the build's
number of log words, counting from its opening. Words of entries that close later stay counted, and so does one of
two words of the same trial when their entries merge. A candidate that would need a word beyond the limit is not
recorded, and its entry becomes incomplete.

* At the end event of trial t, every entry whose last trial is below t is swept.
* At the close of a block set, every remaining entry is swept.

A swept entry that is not near the block end closes normally. A near one that is carried closes too, because an entry
is carried at most once, but it gets the ``forced`` flag and is counted in ``CNT_FORCED``. A near entry that is not
carried goes to the beam's carry store with its recorded members, unless it is incomplete or the store already holds
64 entries of that beam. In those two cases it closes with the ``forced`` flag and is counted in ``CNT_CARRY_FULL``.
A near entry always has a recorded member, because its highest member is within reach.

Entries swept together are handled in index order, and each closed entry is handed to top-K. The recorded members of
a beam's carried entries fit in one block set's log words, because they all come from one block set, and only the
records of the previous block set are ever delivered.

When a block set of a beam opens, the beam's carried entries are loaded into the table in the order they were stored
(indices 0 upwards) and the beam's carry store is emptied. A loaded entry is carried, keeps its best member, count and
ranges, has no member of the current set yet, and has its highest recorded trial as its last trial. Its recorded
members give its extents as defined above. A carried cluster is reported in the list of the block set in which it
closes.

A block set closes after the end event of its last trial, before the start event of a block that opens another set,
or at a flush. A flush closes every open entry instead of carrying it, and then, in ascending beam order, for every
beam that still has carried entries produces one extra list (flagged ``flush``) in which all of them close in the order
they were stored. A flush list carries the index and bank of the block set in which its entries were carried, and its
gap and break flags are clear. Its entries close normally (not forced). At a flush every entry closes without the
``forced`` flag and without a count, a carried one near the block end included, because nothing can extend it any
more. A flush adds nothing to ``CNT_MISSING`` or ``CNT_ORDER``, and it waits for a block that was still in progress
(ended short by a header that arrived while disabled) to be processed first.

Candidate rate
~~~~~~~~~~~~~~

Peaks of one level are never adjacent, so the peak detector confirms at most one candidate per two level samples of
each level. That is at most 1,008 candidates per series-block of 2,016 slots in the large build (240 per 480 in the
small build), or one per two slots.

The table accepts one candidate per clock. A candidate that links n entries holds it for n - 1 more clocks, one for
each entry folded into the lowest one. Every folded entry was opened by an earlier candidate of the same block set or
loaded from the carry store at its opening, so counted from the opening of the set, the folds add at most one clock
per candidate plus one per loaded entry. A single candidate can still cost many clocks, and on average the table
alone takes up to two clocks per candidate, which is the peak detector's worst case with no margin.

Other costs come on top. A candidate that opens an entry in a full table waits at least three more clocks for the
early close of the victim, and then for its drain. A start event takes a few clocks plus two for each log word
delivered at that trial, an end event waits until the table and the drain are empty, every swept entry takes one clock
in the drain, and the close of a block set that carried entries takes one clock for each log word of the set.

So a candidate storm makes the clustering fall behind. The candidate FIFO then fills, and the scheduler issues slots
only while the FIFO can take a bundle from every slot in flight, so the datapath slows down and nothing is dropped or
reordered.

Top-K and lists
---------------

Candidates are ordered by their member key. A higher S/N comes first, then a lower ToA, then a lower trial, then a
lower level, then a lower template, which makes every key unique. The clustering keeps the best member of an entry by
this key.

Each block set's list keeps the K clusters closed into it with the highest S/N of their best members, sorted by that
S/N, highest first, and counts the rest as discarded in the list header and in ``CNT_DISCARD``. Clusters of equal S/N
are ranked by the order in which they closed into the list, the earlier first, both for the cut at K and for the
order within the list, so every cluster of a list has its own place. Clusters close in the order of the events that
close them: an early close at the candidate that forces it, and the entries of one sweep (at an end event, at the
close of the set or at a flush) in index order. A flush list closes its carried entries in the order they were
stored. For example, with K = 4 and clusters closing in the order A (S/N 20.0), B (15.0), C (20.0), D (12.5), E (15.0)
and F (20.0), the list holds A, C, F, B and discards D and E. A list is written even when it holds no cluster.

A list is a header record followed by its candidate records, each 32 bytes, stored as four little-endian 64-bit words
(word 0 at the lowest address). Fields that are not listed read as zero.

List header record:

====== ======= ==================================================================================
word   bits    field
====== ======= ==================================================================================
0      63:0    block-set index (sample index of the set's first header)
1      7:0     number of candidate records that follow
1      10:8    beam
1      31:16   clusters closed into this list (saturating)
1      47:32   clusters discarded by top-K (saturating)
1      63:48   forced closes in this list's set (saturating)
2      0       gap: some block of the set had a gap verdict
2      1       break: the set was opened by an order break
2      2       flush: the list was produced by a flush
2      3       the bank the set used
2      4       partial: judged by the coincidence stage before its rule held (see Cross-beam coincidence)
2      15:8    records flagged as interference by the coincidence stage (before any removal)
2      23:16   records removed by the coincidence stage
3      63:56   record type 0x01
====== ======= ==================================================================================

Candidate record:

====== ======= ==================================================================================
word   bits    field
====== ======= ==================================================================================
0      63:0    ToA, integer raw samples (``toa[67:4]``)
1      3:0     ToA fraction (``toa[3:0]``)
1      23:4    S/N, Q8
1      26:24   level
1      29:27   template
1      31:30   tau state ``st`` of the tau holder
1      39:32   ``tau8`` of the tau holder
1      49:40   trial
1      52:50   beam
1      56      gap flag of the best member's block
1      57      carried: the cluster was carried from the previous block set
1      58      forced: the cluster was closed early
1      61:59   level of the tau holder
1      62      saturated: some member of the cluster was saturated (see Saturation)
2      15:0    member count
2      25:16   lowest member trial
2      35:26   highest member trial
2      38:36   lowest member level
2      41:39   highest member level
3      31:0    ``time_hi - time_lo`` of the members, integer raw samples
3      39:32   coincidence mask: bit b set when a record of beam b coincides (see Cross-beam coincidence)
3      40      interference: the mask holds at least ``COIN_BEAMS`` beams
3      63:56   record type 0x02
====== ======= ==================================================================================

Ring
~~~~

The ring holds ``RING_SIZE`` records of 32 bytes from ``RING_BASE``. Head and tail are record indices with a wrap bit
in bit 20. The fill is the head index minus the tail index, plus ``RING_SIZE`` when the wrap bits differ, and a
pointer's wrap bit toggles each time its index passes ``RING_SIZE - 1``. A list of n candidates is written
only if ``1 + n`` records are free. Its records go to consecutive indices from the head, wrapping at ``RING_SIZE``, and
the head advances by ``1 + n`` after the last write response of the list, so software never sees a record before it
has landed. A list that does not fit is not written at all. It is counted in ``CNT_LIST_DROP``, its candidates in
``CNT_CAND_DROP``, and ``IRQ_STATUS.list_drop`` is raised. Every record is written as its own two-beat burst.

A write error response (SLVERR or DECERR, both handled alike) is counted in ``CNT_RING_ERR``, one for each record,
and raises ``IRQ_STATUS.error``. The record is not written again, and its list still counts as written: the list is
counted in ``CNT_LIST``, raises ``IRQ_STATUS.list``, and the head advances by ``1 + n`` after the list's last write
response, exactly as for a list without errors. Software that reads the record's slot finds whatever the memory
kept there, which may be an older record or the new one, so it should look at ``CNT_RING_ERR`` before it trusts the
records between tail and head. The list's triggers are not affected.

Triggers
~~~~~~~~

Every record of a list with S/N at or above ``TRIG`` of the list's bank becomes one trigger of two beats, word 0 of the
record and then word 1 with ``tlast``. This holds whether or not the list fits in the ring. Triggers queue in a FIFO
of 16 triggers, in list order. A trigger that does not fit whole is dropped and counted in ``CNT_TRIG_DROP``, and
``IRQ_STATUS.trig_drop`` is raised. A stalled trigger stream never blocks the ring and a full ring never blocks the
triggers.

Cross-beam coincidence
----------------------

Terrestrial interference reaches many beams at the same time and over much the same DM trials, while a real pulse
is seen in one beam or a few neighbours. The coincidence stage sits between top-K and the ring writer. It compares
every list's candidate records with the records of the other active beams' lists and flags, or removes, the records
seen in too many beams. ``COIN_CTRL.mode`` selects what it does:

========= =====================================================================================================
mode      behaviour
========= =====================================================================================================
off (0)   Lists and triggers are exactly as described above. Every coincidence field and counter stays zero.
flag (1)  Every list is judged and written whole, with each record's mask and interference flag and the
          header's flagged count.
drop (2)  As flag, but the interference records are left out of the list. The header's count gives the records
          that follow, and its removed count and ``CNT_COIN_DROP`` give the records left out. A list left with no
          record is still written.
========= =====================================================================================================

The coincidence registers can only be written while idle, so the mode never changes with lists in flight. The stage
works on the lists that top-K keeps (K per beam and set), not on every cluster, so an interference storm that fills a
beam's list still hides that beam's weaker clusters from the comparison.

The rest of this section describes the flag and drop modes.

Coincidence rule
~~~~~~~~~~~~~~~~

Two candidate records a and b of different beams coincide when all three of these hold:

- their lists' block-set indices differ by at most the block length, ``|P_a - P_b| <= MFB_BLOCK`` as 64-bit
  unsigned numbers,
- their integer times differ by at most ``COIN_TIME``. The integer time is ``toa[35:4]`` as a 32-bit number, as in the
  clustering, and the difference is taken modulo 2^32 as a signed number,
- their member trial ranges, each widened by ``COIN_TRIAL`` on both sides, overlap:
  ``lo_a <= hi_b + 2 * COIN_TRIAL`` and ``lo_b <= hi_a + 2 * COIN_TRIAL``, with ``lo`` and ``hi`` the lowest and
  highest member trials of the candidate record.

A record's mask has bit b' set when at least one record of beam b' that the record met (see below) coincides with it.
Only other active beams can appear in a mask. The record is interference when its mask holds at least
``COIN_BEAMS`` beams.

Arrival and the compare pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Lists reach the stage one at a time in the order top-K closes them (their arrival order). Each arriving list runs a
compare pass against the key store, which holds one key per candidate record of earlier lists: the list's beam and
set index, the record's integer time, its trial range and a mask. During the pass every record of the arriving list
is compared with every key of another beam, and for each coinciding pair the key's beam goes into the new record's
mask and the new list's beam into the key's mask. Keys of the arriving list's own beam are skipped. When the pass
ends, the new list's keys are appended to the key store in list order with the masks that the pass gave them. Then
the beam's latest set index is set to the list's set index, even when it is lower than the one before. A list that arrives later therefore sees this list's keys, and ORs its own
beam into their masks, up to the moment this list is judged.

The key store holds ``4 * beams * K`` keys (512 in the large build, 32 in the small one) in arrival order. A key of
beam b and set index P is expired when every other active beam has a latest set index above ``P + MFB_BLOCK`` (unsigned,
64 bits, the sum taken modulo 2^64), because no list that could coincide with it is still to come from those beams.
Expiry is decided at the start of every compare pass, with the latest indices as they stand then. Expired keys take no part in that pass or
any later one, so their masks no longer change. When the pass ends, the expired keys at the oldest end of the store
are freed, up to the first key of a list not yet judged. A list whose keys do not fit in the remaining room then frees
the oldest keys of judged lists, expired or not, until they fit. Keys of a list not yet judged are never freed, and
there is always room, because the store holds more keys than the record store can hold records of lists not yet
judged.

Judgement
~~~~~~~~~

Lists are judged, and then written to the ring, in arrival order. The masks of a list are final when it is judged,
and that is also when its interference flags, its header counts and the coincidence counters are decided. A list
(b, P) is judged once every other active beam's latest set index is at least P. The check is made after every compare
pass (with the latest indices it leaves) and before the next pass starts, for the oldest list not yet judged, then the
next, and so on, so a list whose rule holds still waits for the older ones. In ordinary traffic every list of a block
period is judged when the last beam's list of that period has ended its pass. With a single active beam every list is
judged right after its own pass.

Partners that arrive after a list has been judged (for example a cluster that the clustering carries into its beam's
next list) still see the judged list's keys. The later record is flagged and the judged record keeps the mask it had.

A list can also be judged before its rule holds. It is then marked partial in its header (``[4]`` of word 2) and
counted in ``CNT_COIN_PARTIAL``:

- The record store holds ``2 * beams * (K + 1)`` records (272 in the large build, 20 in the small one) in at most
  ``4 * beams`` lists (32 and 8). When a list has ended its pass, and the records of the lists not yet judged,
  together with its own ``1 + n`` records, are more than the record store holds, or the lists not yet judged,
  together with it, are more than the list limit, the oldest list not yet judged is judged at once. This repeats
  until they fit. The new list then enters once the ring writer has taken enough records of the judged lists. This
  is what happens when an active beam's data stop.
- At the drain (see Control), once every list of the block sets in flight has ended its pass, every list not yet
  judged is judged in arrival order. Every list that arrives after that point (the flush lists) is judged right after
  its own pass.

A list is marked partial only when its rule did not hold at its judgement.

When ``STATUS.idle`` is set, the key store is empty and no beam has a latest set index, so a new run starts afresh.

Triggers with coincidence
~~~~~~~~~~~~~~~~~~~~~~~~~

In the flag and drop modes the triggers of a list are decided when its compare pass ends, by the rule of the
Triggers section, and queued in list order. They never wait for the record store or the ring. When
``COIN_CTRL.veto`` is set, a record at or above ``TRIG`` whose mask at the end of its own pass already holds
``COIN_BEAMS`` beams is not sent and is counted in ``CNT_COIN_VETO``. It is not counted in ``CNT_TRIG`` or
``CNT_TRIG_DROP``. The veto is causal: the mask at that point comes only from the lists that arrived earlier, so the
beams whose lists arrive first in an interference event still trigger, and a trigger once sent is never recalled.
The record written to the ring carries the final mask, which may hold more beams. The trigger beats are words 0 and
1 of the record, which hold no coincidence field.

Latency
~~~~~~~

A trigger leaves within 4,096 clocks of the close of its beam's block set in every mode, as long as the ring writer
keeps taking records. The compare pass of a list takes about one clock per key in the store, at most 512 in the large
build and 32 in the small one. Note that the stage holds one arriving list at a time. When the record store is full
of judged lists and the ring's write channel stalls, an arriving list still sends its triggers, but the next list
waits in top-K until the first one has moved into the store. A stall shorter than the interval between two lists
therefore delays no trigger. With the mode off, the triggers leave as the ring writer takes the records, as they
always have, so a stalled ring write channel delays them too.

A list in the flag or drop mode reaches the ring within one block period of the close of the block set that
completes its judgement (the last of the other beams' lists of its period). We call the clocks from that close to the
list's last ring write the list latency. Note that a beam's list can therefore reach the ring up to about one block
period after its own set closed, because it waits for the other beams.

Coincidence registers
~~~~~~~~~~~~~~~~~~~~~

``COIN_CTRL``, ``COIN_TIME``, ``COIN_TRIAL`` and ``COIN_BEAMS`` are writable only while idle, and a write at any other
time is refused with SLVERR, as for ``ACTIVE``. ``CNT_COIN_FLAG`` counts the interference records of judged lists
(both modes), ``CNT_COIN_DROP`` the records removed, ``CNT_COIN_VETO`` the vetoed triggers and ``CNT_COIN_PARTIAL``
the lists judged partial.

Context records
---------------

Series s has a 1,024-byte record at ``CTX_BASE + 1024 s``, read and written as one burst of 64 beats. Beat 0 and beat
63 frame the record, and the units own fixed beats in between.

============ ============ ==========================================================================
beats        owner        content
============ ============ ==========================================================================
0            ctx          ``[15:0]`` series, ``[31:16]`` epoch, ``[47:32]`` sequence, ``[127:112]`` 0x4D46
1            time         ``[63:0]`` expected index of the next block, ``[64]`` continuity bit
2 + L        norm         level L: ``[31:0]`` B, ``[63:32]`` S, ``[88:64]`` R
8 to 31      fir          level L from beat ``8 + L * hb`` with ``hb = ceil(16 (taps - 1) / 128)``: history
                          sample h (h = 1 the most recent) in bits ``16 (h - 1)`` up of the concatenated beats
32 to 55     peak         level L from beat ``32 + L * pb``: look-back of the level (outputs of the last two
                          samples, restart and pending state)
63           ctx          ``[15:0]`` series, ``[47:32]`` sequence, ``[95:64]`` check word, ``[127:112]`` 0x4D46
============ ============ ==========================================================================

The peak look-back of level L is concatenated like the filter history. With ``Y = 20 * templates``, bits ``Y-1:0``
hold every template output of the previous sample (template k at bit 20k), bits ``2Y-1:Y`` those of the latest sample,
bit 2Y is set when the latest sample belongs to the current run, bit ``2Y+1`` is set when the latest sample rose above
its predecessor in the same run and beat the detection threshold of its own block set, and the next 3 and 9 bits hold
the latest sample's winning template and that template's group delay from its own bank. The next 20 bits hold the
S/N of the level's last peak with an unscattered tau template (see Tau) and the next 5 bits the number of level
samples from that peak to the latest sample, saturating at 31, which stands for no such peak and then comes with an
S/N of 0. The next 2 bits hold ``W`` (see Saturation) of the previous and the latest sample, in that order. The rest
is zero. The look-back therefore takes ``2Y + 41`` bits, and ``pb = ceil((2Y + 41) / 128)``, which is 3 beats in the
large build and 2 in the small one.

The check word is the CRC-32/MPEG-2 of the record's first 1,008 bytes (beats 0 to 62) in address order, so byte b
of beat n is bits ``[8b+7:8b]`` of the beat. It uses the polynomial 0x04C11DB7, starts from 0xFFFFFFFF, feeds every
byte most significant bit first and applies no reflection and no final XOR. The CRC of the ASCII bytes
``123456789`` is 0x0376E6E7.

A record is absent when its magic, series number or epoch differs from what is expected, when the sequence numbers
of beats 0 and 63 differ (a writeback torn by reset), when the check word differs from the CRC of the beats read,
or when any read beat returned an error response. An absent
record is counted in ``CNT_CTX_ABSENT`` and the block becomes a seed block. ``CNT_CTX_ERR`` counts one for every
read burst with an error beat and one for every write error response, and each raises ``IRQ_STATUS.error``. Each
writeback stores the previous sequence number plus
one, or 0 when the record was absent. Unused bits are written as zero.

A record is never fetched while the same series has a record loading or loaded, is active, in the pipeline,
retiring, waiting for its writeback, or written without a write response. With one active series every block
therefore waits for the previous block's writeback response before its fetch. This keeps the order of the series'
blocks in memory without forwarding. The two context banks are used in strict turn, every request uses ID 0, and a
series starts only in header order.

Write errors
~~~~~~~~~~~~

A writeback that ends with an error response (SLVERR or DECERR, both handled alike) is counted once in
``CNT_CTX_ERR`` and raises ``IRQ_STATUS.error``. It is not retried, and it is the write response that the series'
next fetch waits for, so neither the fetch nor the stream waits any longer because of it. The block whose state was
being written is not affected: its candidates, its list and ``CNT_BLOCK`` are as if the write had succeeded. The
series' next fetch judges the record by the rules above, on whatever the memory kept:

=================================================== ==============================================================
memory after the error                              next block of the series
=================================================== ==============================================================
the whole new record                                continuous
the old record                                      a gap, because the old expected index is one block behind
the new beat 0 but not the new beat 63              a seed block, because the sequence numbers differ, so the
                                                    record is absent
the new beats 0 and 63 but an old beat in between   a seed block, because the check word differs, so the record
                                                    is absent
no record of this series and epoch                  a seed block, because the record is absent
=================================================== ==============================================================

A record whose beats between 0 and 63 were partly lost is taken as good only if the old beats equal the new ones, or
in the rare case (about one in 2\ :sup:`32` for random contents) that the mixed beats give the same check word.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses, and address bits 1:0 are ignored. Writes with partial strobes
update only the strobed bytes. A read or write of an unmapped address, and a write to a read-only register, returns
SLVERR and changes nothing (reads return zero). A write refused by its rule below returns
SLVERR and changes nothing. Reads have no side effects. The write and read channels are independent and the order
between a read and a write in the same clock is free.

"Idle" below means ``STATUS.idle`` is set.

========= ==================== ====== ============ =======================================================================
address   name                 access reset        fields
========= ==================== ====== ============ =======================================================================
0x000     ``ID``               RO     build        ``[31:16]`` 0x4D46, ``[15:8]`` 1 for the large build, ``[7:0]`` 1
0x004     ``SIZE0``            RO     build        ``[7:0]`` beams, ``[23:8]`` trials, ``[31:24]`` levels
0x008     ``SIZE1``            RO     build        ``[15:0]`` block length, ``[23:16]`` templates, ``[31:24]`` taps
0x00C     ``SIZE2``            RO     build        ``[7:0]`` K, ``[15:8]`` open clusters, ``[23:16]`` tau states,
                                                   ``[31:24]`` carried clusters per beam
0x010     ``CTRL``             RW     0            ``[0]`` enable; ``[1]`` swap request (write 1, reads the pending bit);
                                                   ``[4]`` write 1 to clear every counter (reads 0)
0x014     ``STATUS``           RO     0x1          ``[0]`` idle, ``[1]`` bank for new block sets, ``[2]`` swap pending,
                                                   ``[3]`` enabled
0x018     ``EPOCH``            RW     0            ``[15:0]`` epoch; writable only while idle
0x01C     ``ACTIVE``           RW     build        ``[3:0]`` active beams (1 to beams), ``[26:16]`` trials per beam
                                                   (1 to trials); writable only while idle, out-of-range refused
0x020     ``CTX_BASE_LO``      RW     0            ``[31:10]`` bits 31:10 of the context base; writable only while idle
0x024     ``CTX_BASE_HI``      RW     0            bits 63:32 of the context base; writable only while idle
0x028     ``RING_BASE_LO``     RW     0            ``[31:5]`` bits 31:5 of the ring base; writable only while idle
0x02C     ``RING_BASE_HI``     RW     0            bits 63:32 of the ring base; writable only while idle
0x030     ``RING_SIZE``        RW     0            ``[20:0]`` records, 0 or 2 to 2^20 (others refused); writable only while idle
0x034     ``RING_HEAD``        RO     0            ``[20:0]`` head index with the wrap in bit 20
0x038     ``RING_TAIL``        RW     0            ``[20:0]`` tail index with the wrap in bit 20
0x03C     ``IRQ_ENABLE``       RW     0            one bit per status bit
0x040     ``IRQ_STATUS``       W1C    0            ``[0]`` list written, ``[1]`` list_drop, ``[2]`` trig_drop,
                                                   ``[3]`` error, ``[4]`` gap, ``[5]`` idle reached
0x050     ``COIN_CTRL``        RW     0            ``[1:0]`` coincidence mode (0 off, 1 flag, 2 drop; 3 refused), ``[4]``
                                                   trigger veto; writable only while idle
0x054     ``COIN_TIME``        RW     16           ``[15:0]`` coincidence time window, integer raw samples; writable only
                                                   while idle
0x058     ``COIN_TRIAL``       RW     2            ``[9:0]`` trial widening on each side; writable only while idle
0x05C     ``COIN_BEAMS``       RW     build        ``[3:0]`` beams in a mask that make a record interference, 1 to
                                                   beams - 1 (others refused); reset 3 in the large build, 1 in the
                                                   small one; writable only while idle
0x080     ``DET0``             RW     0x00A00      bank 0 detection threshold, ``[19:0]`` signed Q8 (10.0)
0x084     ``TRIG0``            RW     0x01400      bank 0 trigger threshold, ``[19:0]`` signed Q8 (20.0)
0x088     ``LINK0``            RW     16           bank 0 time link, ``[15:0]`` raw samples
0x08C     ``CLIPK0``           RW     3            bank 0 clip factor, ``[3:0]``
0x090     ``SHIFT0``           RW     3            bank 0 smoothing shift, ``[3:0]``
0x094     ``FLOOR0``           RW     16           bank 0 sigma floor, ``[15:0]`` Q4 level units
0x0A0     ``DET1`` ...         RW     as bank 0    bank 1, the same six registers at 0x0A0 to 0x0B4
0x100     ``CNT_BLOCK``        RO     0            series-blocks processed
0x104     ``CNT_GAP``          RO     0            gap verdicts
0x108     ``CNT_SHORT``        RO     0            short blocks
0x10C     ``CNT_LONG``         RO     0            long blocks and runs of stray data beats
0x110     ``CNT_RANGE``        RO     0            blocks discarded for an out-of-range beam or trial
0x114     ``CNT_ORDER``        RO     0            order errors
0x118     ``CNT_MISSING``      RO     0            missing trials
0x11C     ``CNT_CTX_ERR``      RO     0            context AXI error responses
0x120     ``CNT_CTX_ABSENT``   RO     0            records treated as absent
0x124     ``CNT_CAND``         RO     0            candidates
0x128     ``CNT_EARLY``        RO     0            early closes of a full table
0x12C     ``CNT_CARRY_FULL``   RO     0            closes for a full carry store or member record
0x130     ``CNT_FORCED``       RO     0            carried entries forced closed
0x134     ``CNT_DISCARD``      RO     0            clusters discarded by top-K
0x138     ``CNT_LIST``         RO     0            lists written to the ring
0x13C     ``CNT_LIST_DROP``    RO     0            lists dropped for a full ring
0x140     ``CNT_CAND_DROP``    RO     0            candidates in dropped lists
0x144     ``CNT_TRIG``         RO     0            triggers sent
0x148     ``CNT_TRIG_DROP``    RO     0            triggers dropped
0x14C     ``CNT_RING_ERR``     RO     0            ring write error responses
0x150     ``CNT_COIN_FLAG``    RO     0            records flagged as interference
0x154     ``CNT_COIN_DROP``    RO     0            records removed by the coincidence stage
0x158     ``CNT_COIN_VETO``    RO     0            triggers vetoed by the coincidence stage
0x15C     ``CNT_COIN_PARTIAL`` RO     0            lists judged partial
0x400     ``GD[k]``            RW     0            group delay of template k in the inactive bank at 0x400 + 4k,
                                                   ``[8:0]``
0x800     ``COEF[k][j]``       RW     0            tap j of template k in the inactive bank at 0x800 + 4 (32k + j),
                                                   ``[11:0]`` (reads zero-extended)
========= ==================== ====== ============ =======================================================================

Counters are 32 bits and saturate. A counter event in the same clock as a write of ``CTRL[4]`` is lost, because the
clear wins. ``GD`` and ``COEF`` addresses beyond the build's templates and taps return SLVERR.

Banks and swaps
~~~~~~~~~~~~~~~

There are two threshold banks (``DET0`` to ``FLOOR0`` and ``DET1`` to ``FLOOR1``) and two coefficient banks. Each block
set uses the bank that ``STATUS[1]`` showed when it opened, and every unit uses that bank for the whole set. The other
bank is inactive. A set opens with the first of its headers, and at the ports the bank follows from the clock in which
that header beat is accepted. A header accepted before the clock in which the response of the swap write is first
offered opens its set on the old bank, and one accepted in that clock or later opens it on the new bank. A header that
ends a block short, or is held while the block is disabled, takes the bank that shows when its block starts instead. A write to the inactive threshold bank or to the coefficient window (which always addresses the
inactive coefficient bank) is accepted while no swap is pending. A write to the active threshold bank is refused,
except while idle.

Writing 1 to ``CTRL[1]`` requests a swap. ``STATUS[1]`` flips at once, so every block set that opens from then on
uses the other bank. The swap stays pending, and writes to either bank are refused, until every block set that opened
on the old bank has written its list to the ring or dropped it, which is at once when none is in flight (always so
while idle). The list's triggers have been queued or dropped by then, and triggers still waiting on the trigger stream
no longer depend on the bank, so a stalled trigger stream never holds a swap. The pending bit clears at most 8 clocks
after the clock in which the response to the list's last ring write is accepted, or in which ``IRQ_STATUS.list_drop``
is set for a dropped list. A write in those 8 clocks can find the swap still pending or settled. A second request while one is pending is
ignored. A write is checked against the state at the clock edge on which it is accepted.

Control
~~~~~~~

Setting ``CTRL.enable`` starts the block. Clearing it lets the current block finish. A write that sets the enable
again while the block drains (the enable clear and ``STATUS.idle`` clear) is refused, so software waits for idle
before it enables the block again. The ingest keeps accepting that
block's data beats. If a header beat arrives first, the header beat is accepted and the block ends short as usual, but
the header is held and only takes effect once the block is enabled again. Its beam and trial are then checked against
``ACTIVE`` as it stands at that point, and it counts towards the block sets from then on. A held header is lost in a
reset. After the block has ended ``tready`` stays low. A block that is being discarded (out of range, or data beats
past the block's end) is not the current block in this sense. While disabled, ``tready`` stays low in such a
discard, and its data beats are taken and discarded once the block is enabled again. ``tready`` follows the enable one clock late, so a beat can
still be accepted in the clock in which the write response of the clearing write is offered. Once the pipeline, the
writebacks and the back end have drained, the clustering is flushed (the open set closes and every carried entry is
reported in a flush list), and when those lists and their triggers are out, ``STATUS.idle`` rises and
``IRQ_STATUS.idle`` is raised. Setting enable again clears idle. Changing ``ACTIVE``, ``EPOCH``, the bases or the ring
size needs idle. Writing the ring base or size sets head and tail to 0.

With coincidence in the flag or drop mode, the drain judges the lists that the coincidence stage still holds. Once
the block is disabled and every unit ahead of the coincidence stage has emptied (all lists of the sets in flight have
ended their compare passes), every list not yet judged is judged in arrival order, partial where its rule does not
hold. The flush lists that follow are judged right after their own passes, and ``STATUS.idle`` rises only when the
coincidence stage is empty and every list and trigger is out.

Software moves the tail by writing ``RING_TAIL``. A tail write is accepted when its index is below ``RING_SIZE`` and
it moves the tail forward by no more than the current fill, and refused otherwise. A tail write and a head advance in the same clock both take effect, and
the check uses the head before the advance.

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. An event in the same clock as the clearing write
leaves the bit set. ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.
