Murray-MFB interface specification
==================================

Murray-MFB takes blocks of dedispersed samples on a 64-bit AXI4-Stream, keeps the state of every series in external
memory, and returns one sorted candidate list per beam and block set on an AXI4 memory ring, with the brightest
candidates repeated as triggers on a second stream. This document gives everything that can be seen at the ports and
registers. A model built from it alone must reproduce every list record, trigger and counter bit for bit. The last
section specifies the FDMT front end in the same way, a companion block that makes the input stream from filterbank
spectra.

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
  normalizer). Its series' next block is then a gap, or a seed block when the short block was one (see Continuity).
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

Each series' context record holds the expected index of its next block, a continuity bit and a reseed bit. When the
record of a new block is loaded the block gets the first of these verdicts that applies:

* seed, when the record is absent (see Context records), its reseed bit is set or the header has the first-block flag;
* gap, when the continuity bit is clear or the expected index differs from the header's index;
* continuous otherwise.

A gap is counted in ``CNT_GAP``, raises ``IRQ_STATUS.gap``, clears the filter history and the peak look-back, and keeps
the normalizer statistics. Every candidate stamped by a gap block's header carries the gap flag, and so does its list. A seed
block replaces the statistics, outputs zero normalized samples and emits no candidate. After the block the record
holds ``index + block`` as the expected index, and its continuity bit is set unless the block was short. The reseed
bit is set after a short seed block and clear after every other block, so a series seeds again until it has seeded
on a whole block. Such a seed block is not counted in ``CNT_CTX_ABSENT``, because its record is present.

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
series' next block, except after a short seed block, whose values are never used because the next block seeds again.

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
1      57      carried: the cluster was carried from the previous block set, set in every record of a flush list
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
record and then word 1 with ``tlast``. A flush list uses ``TRIG`` of its bank as the register holds it at the flush.
This holds whether or not the list fits in the ring. Triggers queue in a FIFO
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
  judged is judged in arrival order. Every list that arrives after that point (the lists that the flush produces) is
  judged right after its own pass.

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

A trigger leaves within 4,096 clocks of the close of its beam's block set in every mode, counted from the acceptance
of the last data beat of the set's last block, as long as the ring writer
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
1            time         ``[63:0]`` expected index of the next block, ``[64]`` continuity bit, ``[65]`` reseed bit
2 + L        norm         level L: ``[31:0]`` B, ``[63:32]`` S, ``[88:64]`` R
8 to 31      fir          level L from beat ``8 + L * hb`` with ``hb = ceil(16 (taps - 1) / 128)``: history
                          sample h (h = 1 the most recent) in bits ``16 (h - 1)`` up of the concatenated beats
32 to 55     peak         level L from beat ``32 + L * pb``: look-back of the level (outputs of the last two
                          samples, restart and pending state)
63           ctx          ``[15:0]`` series, ``[47:32]`` sequence, ``[95:64]`` check word, ``[127:112]`` 0x4D46
============ ============ ==========================================================================

The peak look-back of level L is concatenated like the filter history. With ``Y = 20 * templates``, bits ``Y-1:0``
hold every template output of the previous sample (template k at bit 20k), bits ``2Y-1:Y`` those of the latest sample,
bit 2Y is set when the latest sample belongs to the current run (clear after a seed block, and set after any other
block, a short one included), bit ``2Y+1`` is set when the latest sample rose above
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
update only the strobed bytes. Bits outside a register's fields are ignored on write and read as zero.
A read or write of an unmapped address, and a write to a read-only register, returns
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
``IRQ_STATUS.idle`` is raised. Clusters that were closed into a set that is still open (by an early close, an
end-event sweep or a forced close of a carried entry) wait in top-K until that set closes. Top-K therefore counts as
drained once it has no list in progress, and those clusters go out in the set's list at the flush. Setting enable
again clears idle. Changing ``ACTIVE``, ``EPOCH``, the bases or the ring size needs idle. Writing the ring base or
size sets head and tail to 0.

With coincidence in the flag or drop mode, the drain judges the lists that the coincidence stage still holds. Once
the block is disabled and every unit ahead of the coincidence stage has drained (all lists of the sets in flight have
ended their compare passes), every list not yet judged is judged in arrival order, partial where its rule does not
hold. The flush starts only after this point, so the lists that it produces are judged right after their own passes.
``STATUS.idle`` rises only when the coincidence stage is empty and every list and trigger is out.

Software moves the tail by writing ``RING_TAIL``. A tail write is accepted when its index is below ``RING_SIZE`` and
it moves the tail forward by no more than the current fill, and refused otherwise. A tail write and a head advance in the same clock both take effect, and
the check uses the head before the advance.

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. An event in the same clock as the clearing write
leaves the bit set. ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.

FDMT front end
--------------

The FDMT front end (``mfb_fdmt``) turns filterbank spectra into the bank's input stream, so its output port connects
straight to the bank's ``s_axis``. We run the initialization and the first K merge levels of the fast dispersion
measure transform (FDMT) on chip as the spectra arrive, write the resulting sub-band rows to rings in external memory,
and then build each trial of an output block as the sum of one row per sub-band, read back at the trial's offset.
The plan that maps trials to rows is computed by software from the band edges and loaded through registers. Every
output sample follows exactly from the spectra, the plan and the registers by the rules below.

============================================== ========== ========
size                                           large      small
============================================== ========== ========
beams (``FDMT_BEAMS``)                         8          2
channels N\ :sub:`f`                           1,024      64
trials N\ :sub:`d`                             1,024      16
output block T                                 1,024      256
merge levels on chip K                         4          3
sub-bands S = N\ :sub:`f` / 2\ :sup:`K`        64         8
samples per row ring R                         4,096      1,024
initialization rows per channel, at most       4          4
window cache per sub-band (``CACHE_BEATS``)    144        40
============================================== ========== ========

A trial d is the dispersion sweep of d samples from the top to the bottom of the band. The trial grid is the FDMT's
own, and the block has no notion of DM units.

Ports
~~~~~

=================== ========= ==============================================================================
port group          direction description
=================== ========= ==============================================================================
``clk``             in        the single clock (384 MHz target)
``rst_n``           in        active-low asynchronous reset
``s_axis_spec_*``   in        spectra: ``tdata[63:0]``, ``tuser[15:0]``, ``tvalid``, ``tlast``, ``tready``
``m_axis_*``        out       series blocks in the bank's input format: ``tdata[63:0]``, ``tuser[15:0]``,
                              ``tvalid``, ``tlast``, ``tready``
``m_axi_*``         out       AXI4 master, 128-bit data, 64-bit address, all five channels, ID width
                              ``AXI_ID_W`` (parameter, default 4)
``s_axil_*``        in        AXI4-Lite slave, 12-bit address, 32-bit data
``irq``             out       level interrupt, high while any enabled status bit is set
=================== ========= ==============================================================================

The master issues INCR bursts of 16-byte beats (``awsize``/``arsize`` = 4) with ID zero in both directions, and never
crosses a 4 KB boundary. Every write is a single beat (``awlen`` = 0). Reads are bursts of 1 to 16 beats with every
beat's data used. The cache, protection, QoS and lock signals are not present.

The reset rule is the bank's. While ``rst_n`` is low and at the first two rising clock edges after it rises, every
``ready`` and ``valid`` output is low. Reset returns every register to its reset value, clears every counter, both
mask banks and every beam's state, and abandons any memory transaction in flight, so the memory behind the master
must be reset with the block. The plan tables are RAM and keep their contents. There is one clock domain and no
partial reset.

Input spectra
~~~~~~~~~~~~~

A spectrum is one header beat followed by N\ :sub:`f`/8 data beats. ``tuser[0]`` marks the header beat.

============ ===================================================================================
beat         content
============ ===================================================================================
header       ``tdata`` is the 64-bit spectrum index (the sample time). ``tuser[3:1]`` beam,
             ``tuser[4]`` restart flag, ``tuser[15:5]`` ignored. ``tlast`` is ignored.
data         eight 8-bit unsigned channel values, channel 8n in ``tdata[7:0]`` up to channel
             8n+7 in ``tdata[63:56]``. ``tuser[15:1]`` is ignored. ``tlast`` marks the last beat.
============ ===================================================================================

Channel 0 is the top of the band (the highest frequency). Spectra are expected in index order, and for every index
each active beam's spectrum once, beams ascending. ``tready`` is high at every clock outside reset and the two clocks
after it. The input never applies backpressure, so every rule below ends in accepting the beat.

A header beat is handled by the first of these rules that applies:

1. While the block is disabled the spectrum is discarded with its data beats and counted in ``CNT_DISCARD``.
2. A beam at or above ``ACTIVE.beams`` discards the spectrum with its data beats, counted in ``CNT_RANGE``.
3. When the input FIFO has no room for a whole spectrum at that clock, the spectrum is discarded with its data beats
   and counted in ``CNT_OVERFLOW``. Its beam restarts at its next admitted spectrum.
4. Otherwise the spectrum is admitted and counted in ``CNT_SPECTRA``.

Framing follows the bank's rules. A header beat always ends the current spectrum and starts a new one.

* A spectrum that ends before N\ :sub:`f`/8 data beats (by ``tlast`` on an earlier beat, by the next header, or by
  the disable) is short. It is completed with the ``FILL`` value in every missing channel and counted in
  ``CNT_SHORT``.
* Data beats after the N\ :sub:`f`/8-th and before the next header are discarded, and the spectrum is counted once
  in ``CNT_LONG``.
* Data beats with no admitted spectrum in progress (after reset, after a complete spectrum or after one ended by
  ``tlast``) are discarded, and each run of them is counted once in ``CNT_LONG``. The data beats of a spectrum
  discarded by rules 1 to 3 are not counted again.

The FIFO holds ``FDMT_BEAMS`` + 1 whole spectra. Room for a spectrum is taken at its header and given back as stage 1
reads the spectrum, which it starts once the spectrum is complete. A spectrum ended by the next header is complete only
at that header, and the place beyond ``FDMT_BEAMS`` holds it while the next set arrives. Stage 1 takes at most
``PLAN_ROWS[0] + 64`` clocks per spectrum, as long as the memory accepts a write address and a data beat at every clock
and returns each write response within 128 clocks. A set of up to ``FDMT_BEAMS`` spectra sent back to back at one beat a
clock is therefore absorbed whole whenever its first header comes at least ``ACTIVE.beams * (PLAN_ROWS[0] + 64)`` clocks
after the previous set's first header, also when the previous set's last spectrum is ended by that header. In the large
build near the widest band (F = 2,264) this is 8 * (2,051 + 64) = 16,920 clocks, against 24,576 clocks for one 64 us
sample interval at 384 MHz, so one index's spectra of all beams every sample interval never overflow.

Continuity and restarts
~~~~~~~~~~~~~~~~~~~~~~~

A beam restarts at the index r of an admitted spectrum when any of these holds:

* it is the beam's first admitted spectrum since the block was enabled,
* the header's restart flag is set,
* r is not one above the beam's previous admitted index (a gap, also counted in ``CNT_GAP``),
* the beam lost a spectrum to rule 3 since its previous admitted spectrum.

Each restart is counted once in ``CNT_RESTART``, however many of the reasons hold. ``CNT_GAP`` counts every admitted
spectrum whose index is not one above the previous admitted index of its beam since enable, whether or not another
reason holds too. An index that goes backwards (r at or below the previous index) is a gap like any other. Its effect
on block sets is given under Restarts and block sets.

Mask and fill
~~~~~~~~~~~~~

There are two mask banks of N\ :sub:`f` bits. When bit c of the bank that a spectrum uses is set, channel c's value is
replaced by ``FILL[7:0]`` before stage 1. ``STATUS[1]`` names the active bank, which new spectra use. Software writes
the inactive bank at any time through the mask window (word w holds channels 32w to 32w+31, channel 32w in bit 0),
and reads of the window return the inactive bank. Reset clears both banks and makes bank 0 active.

Writing 1 to ``CTRL[1]`` requests a swap. When the block is disabled, or enabled with no spectrum admitted since enable,
the swap takes effect at once: ``STATUS[1]`` flips and nothing is dropped. Otherwise the request fixes the boundary

  K\ :sub:`eff` = the smallest multiple of T strictly greater than the newest index admitted on any beam,

and the swap is pending (``STATUS[2]``, also read in ``CTRL[1]``). While it is pending, an admitted spectrum with an
index at or above K\ :sub:`eff` uses the new bank and any other the old one. The swap takes effect, and the pending bit
clears, when the first spectrum with an index at or above K\ :sub:`eff` is admitted. From then on every spectrum uses
the new bank whatever its index. A pending swap also takes effect when the enable is cleared, because no block set
starts after that. While a swap is pending, writes to the mask window return SLVERR and a second request is ignored.

An output block spans more than T spectra, so the block that holds the boundary would mix the two masks along a path
that moves with trial. Block K\ :sub:`eff`/T - 1 of every beam is therefore not sent, and it is counted in
``CNT_DROP_SWAP`` when it would have become ready. For example, with T = 256 and 16 trials, a request while the newest
admitted index is 1,000 gives K\ :sub:`eff` = 1,024. Block 3 (spectra 768 to 1,038) of every beam is dropped, and
block 4 is the first one made wholly with the new mask.

The request is taken at the clock edge at which the write response of the ``CTRL`` write is first offered. Headers
accepted at least 8 clocks before that edge count in the newest index, headers accepted at or after it do not, and
a header in between may fall on either side.

The plan
~~~~~~~~

The band is described by one integer F, the top frequency in units of the channel width. Channel edge e (e = 0 to
N\ :sub:`f`) lies at frequency F - e, so channel c spans F - c down to F - c - 1. The supported range is
2 N\ :sub:`f` <= F <= 100 N\ :sub:`f`, from a band whose bottom is half its top (the widest) to one whose bottom is
0.99 of its top (the narrowest). The normalized dispersion delay across the span between edges a < b is

  D(a, b) = [(F-a)\ :sup:`2` - (F-b)\ :sup:`2`] F\ :sup:`2` (F-N\ :sub:`f`)\ :sup:`2` /
  ((F-a)\ :sup:`2` (F-b)\ :sup:`2` [F\ :sup:`2` - (F-N\ :sub:`f`)\ :sup:`2`]),

so that D(0, N\ :sub:`f`) = 1. A fraction x = num/den >= 0 becomes a 17-bit Q16 value by rounding half up,

  q16(x) = floor((65536 num + floor(den/2)) / den),

computed on the exact integers, which fit in 128 bits over the supported range. A Q16 value applied to a row or trial
number n rounds the same way: n * q = (n q + 32768) >> 16.

Sub-band s of level m (m = 0 is the single channels, up to m = K) covers channels s 2\ :sup:`m` to
(s+1) 2\ :sup:`m` - 1, between edges a = s 2\ :sup:`m` and b = a + 2\ :sup:`m`. At merge level m (1 to K) sub-band s
combines the upper sub-band u = 2s (higher frequencies) and the lower sub-band l = 2s+1 of level m-1. Its split
ratio is the share of the lower half in the sub-band's delay, R\ :sub:`m`\ (s) = q16(D(c, b) / D(a, b)) with
c = a + 2\ :sup:`m-1`. The common factors cancel in this quotient, which leaves

  D(c, b) / D(a, b) = [(F-c)\ :sup:`2` - (F-b)\ :sup:`2`] (F-a)\ :sup:`2` / ((F-c)\ :sup:`2` [(F-a)\ :sup:`2` -
  (F-b)\ :sup:`2`]).

The stage-2 ratios of the S sub-bands of level K are J\ :sub:`s` = q16(D(a, b)) and O\ :sub:`s` = q16(D(0, b)). For
trial d,

  j\ :sub:`s`\ (d) = (d J\ :sub:`s` + 32768) >> 16 is the row of sub-band s that the trial uses,

  o\ :sub:`s`\ (d) = (d O\ :sub:`s` + 32768) >> 16 is the delay from the top of the band to the bottom of sub-band s.

Row counts n\ :sub:`m`\ (s) are computed top down, so that a plan never reads a row outside a count:

1. n\ :sub:`K`\ (s) = j\ :sub:`s`\ (N\ :sub:`d` - 1) + 1, with N\ :sub:`d` the number of trials the plan is made for
   (``ACTIVE.trials``).
2. For m = K down to 1 and every sub-band s of level m, with j = n\ :sub:`m`\ (s) - 1 the top row,
   d\ :sub:`l` = (j R\ :sub:`m`\ (s) + 32768) >> 16 and d\ :sub:`u` = j - d\ :sub:`l`, the lower sub-band gets
   n\ :sub:`m-1`\ (2s+1) = d\ :sub:`l` + 1 rows and the upper one n\ :sub:`m-1`\ (2s) = d\ :sub:`u` + 1.
3. n\ :sub:`0`\ (c) is the number of initialization rows of channel c, which must be 1 to 4.

``PLAN_ROWS[m]`` is the sum of n\ :sub:`m` over the level's sub-bands, and ``PLAN_WINDOW`` is the largest window
(see Stage 2) over every sub-band s and every row j that some trial 0 to N\ :sub:`d` - 1 uses:

  window(s, j) = floor((T - 1 + o\ :sub:`s`\ (d\ :sub:`last`)) / 8) - floor(o\ :sub:`s`\ (d\ :sub:`first`) / 8) + 1,

where d\ :sub:`first` and d\ :sub:`last` are the first and the last trial with j\ :sub:`s`\ (d) = j.

The plan generator ``sw/mfb_fdmt_plan.c`` computes all of this from N\ :sub:`f`, N\ :sub:`d`, K, T and F. As an
example, the small build at F = 128 with 16 trials has J = 3,010, 3,678, 4,558, 5,745, 7,382, 9,706, 13,118 and
18,339 from the top sub-band down, O ends at 65,536 for the bottom sub-band, the level-3 row counts are 2, 2, 2, 2, 3,
3, 4 and 5, and ``PLAN_WINDOW`` is 34.

Plan tables
^^^^^^^^^^^

The plan is written through ``PLAN_INDEX`` (table in bits 19:16, entry in bits 15:0) and ``PLAN_DATA``. A write to
``PLAN_DATA`` stores its value in the entry that ``PLAN_INDEX`` names and then adds one to the entry field.

======= ============================== ====================================================================
table   entries                        ``PLAN_DATA`` fields
======= ============================== ====================================================================
0       channel c, 0 to N\ :sub:`f`-1  ``[2:0]`` n\ :sub:`0`\ (c), 1 to 4
m       sub-band s of merge level m    ``[16:0]`` R\ :sub:`m`\ (s), at most 65,536; ``[27:17]``
(1..K)  (0 to N\ :sub:`f`/2\ :sup:`m`  n\ :sub:`m`\ (s), 1 to 258 - 2\ :sup:`m`
        - 1)
8       sub-band s of level K          ``[16:0]`` J\ :sub:`s`, at most 65,536
9       sub-band s of level K          ``[16:0]`` O\ :sub:`s`, at most 65,536
======= ============================== ====================================================================

A ``PLAN_DATA`` write to an entry outside its table, to another table number, or with a field outside the range
above returns SLVERR, stores nothing and leaves ``PLAN_INDEX`` unchanged. Bits above the fields are ignored.

The block keeps no copy of the band, so the tables, ``PLAN_ROWS`` and ``PLAN_WINDOW`` must come from one run of the
generator for the ``ACTIVE.trials`` in use. The enable checks only the declared totals: a write that sets
``CTRL.enable`` is refused when any ``PLAN_ROWS[m]`` (m = 0 to K) is zero or above its capacity below, or
``PLAN_WINDOW`` is zero or above ``CACHE_BEATS``. The refused write returns SLVERR, the enable stays clear, and
``STATUS[4]`` and ``IRQ_STATUS.plan`` are set.

The capacities cover every plan that the generator makes in the supported range for up to the build's trials. They
are the largest ``PLAN_ROWS[m]`` over the range, rounded up to a multiple of 16, and the ring length of merge level m,
the smallest power of two at least two above the level's largest shift d\ :sub:`l`.

========================== ====================================== ==============================
capacity                   large (m = 0, 1, 2, 3, 4)              small (m = 0, 1, 2, 3)
========================== ====================================== ==============================
largest ``PLAN_ROWS[m]``   2,051, 1,539, 1,283, 1,155, 1,091      80, 48, 32, 24
row capacity ``ROWS[m]``   2,064, 1,552, 1,296, 1,168, 1,104      80, 48, 32, 32
largest shift at level m   -, 3, 6, 11, 21                        -, 1, 1, 2
delay ring length          -, 8, 8, 16, 32                        -, 4, 4, 4
largest ``PLAN_WINDOW``    137 (at the narrowest band)            34
========================== ====================================== ==============================

Stage 1 rows
~~~~~~~~~~~~

Let x\ :sub:`c`\ (t) be channel c of the beam's spectrum with index t, after mask and fill. Every row is an unsigned
16-bit value, and a row of level m and number j is referenced to time t, the arrival of the bottom of its sub-band.

* Initialization: Row\ :sub:`0`\ [c][j](t) = x\ :sub:`c`\ (t) + ... + x\ :sub:`c`\ (t - j), for j = 0 to
  n\ :sub:`0`\ (c) - 1.
* Merge level m: Row\ :sub:`m`\ [s][j](t) = Row\ :sub:`m-1`\ [2s+1][d\ :sub:`l`\ (j)](t) +
  Row\ :sub:`m-1`\ [2s][d\ :sub:`u`\ (j)](t - d\ :sub:`l`\ (j)), for j = 0 to n\ :sub:`m`\ (s) - 1, with
  d\ :sub:`l`\ (j) = (j R\ :sub:`m`\ (s) + 32768) >> 16 and d\ :sub:`u`\ (j) = j - d\ :sub:`l`\ (j).

Row j of level m therefore depends only on spectra t - j to t, and it is the sum of at most j + 2\ :sup:`m` channel
values of at most 255. The row count limit of the plan tables keeps j + 2\ :sup:`m` <= 257, so every row is exact
in 16 bits. Values of spectra from before the beam's last restart may enter rows, but no sent sample uses such a row
(see Restarts and block sets).

Plan errors. An operand row at or above its sub-band's row count reads as zero. A row whose running number within its
level (the rows of the sub-bands before it, plus j) is at or above the level's row capacity is not kept and reads as
zero wherever it is used, and at level K it is not written to memory. Each row computed with an operand that read as
zero for either reason counts one in ``CNT_PLAN_ERR``, once per spectrum. A plan from the generator never does this.

Memory layout and tiles
~~~~~~~~~~~~~~~~~~~~~~~

Every level-K row of every beam has a ring of R 16-bit samples in memory. With r the row's running number (the rows of
sub-bands 0 to s-1 of level K, plus j) and ``ROWS[K]`` the level's row capacity, the ring of row r of beam b starts at
byte ``BASE + (b * ROWS[K] + r) * 2R``, and sample t of the row sits at byte offset ``(t mod R) * 2`` in it, little
endian. A 16-byte beat holds samples 8n to 8n+7 of one row, sample 8n+i in bits ``[16i+15:16i]``. ``BASE`` is 4 KB
aligned, so every ring starts on a 4 KB boundary in the large build and on a 2 KB boundary in the small one. The
store takes ``ACTIVE.beams * ROWS[K] * 2R`` bytes, about 72 MB in the large build and 128 KB in the small one with
every beam active.

Rows reach memory through a tile of eight spectra per beam. The slot of a spectrum in its tile is its index mod 8. When
the spectrum in slot 7 of a tile has passed stage 1, each of its rows is written as one beat. The beat's ``wstrb``
covers exactly the slots whose spectra the beam admitted since its last restart, two bytes per slot (slot i in
``wstrb[2i+1:2i]``), so it is all ones except in a beam's first tile after a restart. A restart (of any cause) and a
disable flush the beam's open tile: each of its rows is written with ``wstrb`` on the received slots only. Rows are
written in running order, and tiles in the order they close.

The written-through index of a beam is the newest admitted index whose writes, and those of every index the beam
admitted before it since its last restart, have all had their responses, whether OKAY or an error. A restart resets it
to none. Because every tile is written only when it closes, the index moves in steps that end at a slot 7, or at the
last received slot of a flushed tile.

Stage 2 and block sets
~~~~~~~~~~~~~~~~~~~~~~

Block k of a beam covers the band-top times kT to kT + T - 1. With A = ``ACTIVE.trials``, trial d (0 to A - 1) of
block k has the samples i = 0 to T - 1, at band-top time t = kT + i:

  sum\ :sub:`d`\ (t) = sum over s of Row\ :sub:`K`\ [s][j\ :sub:`s`\ (d)](t + o\ :sub:`s`\ (d)),

  out = sat16((sum\ :sub:`d`\ (t) - ``OUT_OFFSET``) >>> ``OUT_SHIFT``).

The difference is a signed 25-bit value (the sum is below 2\ :sup:`22`, ``OUT_OFFSET`` is 24 bits), the shift is
arithmetic and rounds towards minus infinity, and a result outside -32,768 to 32,767 is clamped to the nearer limit
and counted in ``CNT_SATURATE``. Since o\ :sub:`s`\ (d) >= j\ :sub:`s`\ (d) and o\ :sub:`s`\ (d) <= d, block k
depends only on spectra kT to kT + T + A - 2, which we call its span. Neighbouring blocks share A - 1 spectra.

Each sub-band keeps a double-buffered cache of ``CACHE_BEATS`` beats. The window of row j of sub-band s in block k is
fetched when a trial first needs it. The fetch starts at the beat that holds sample kT + o\ :sub:`s`\ (d\ :sub:`first`),
covers at least the beat that holds kT + T - 1 + o\ :sub:`s`\ (d\ :sub:`last`), and never reads past the beat that holds
kT + T - 1 + o\ :sub:`s`\ (A - 1) (d\ :sub:`first` and d\ :sub:`last` are the first and last of the trials 0 to A - 1
that use row j). It is split into bursts of at most 16 beats that cross neither a 4 KB boundary nor the end of the ring.
The order of the fetches and their split are free within these rules. A trial sample whose row lies outside its cached
window reads as zero, and so does a term whose row j\ :sub:`s`\ (d) is at or above n\ :sub:`K`\ (s) or was not kept (its
running number at or above ``ROWS[K]``). An output sample with any such term counts one in ``CNT_PLAN_ERR``.

Read after write. Block k of a beam becomes ready when the beam's written-through index is at least kT + T + A - 2,
the last spectrum of its span. Every fetch of the block reads beats at or below the beat holding that spectrum, and
that beat has been written because its tile has closed, so no fetch reads a sample before the response of its
write. A block set, the A blocks (trials 0 to A - 1 in order) of one beam and one k, is handled as a whole. Ready
block sets go out oldest k first, and in ascending beam order when two have the same k. Nothing of another beam comes
between the blocks of a set. A trial's block starts only when every sub-band's window for it is in the cache, so a
block once started is always sent whole.

Ring overtaking. Input never waits, so a ring position can be written again while stage 2 still needs it. A fetch
whose window starts at beat floor8(w) (w the first sample of the fetch) is valid only if the beam's newest admitted
index stays below floor8(w) + R from the fetch's issue to its last data beat. Otherwise the rest of the block set
(every trial not yet started) is dropped and counted once in ``CNT_DROP_OVERTAKE``, and output goes on with the next
ready block set. No sample is ever sent from a position that was written again. With R = 4T this takes a stall of
about two block periods.

Output blocks. Each block is sent as one header beat and T/4 data beats in the bank's input format (see Input
stream). The header carries ``tdata`` = kT, ``tuser[0]`` = 1, ``tuser[3:1]`` the beam, ``tuser[13:4]`` the trial,
``tuser[14]`` the first-block flag, ``tuser[15]`` = 0, and ``tlast`` = 0. Data beat n holds samples 4n to 4n+3 (sample
4n in ``tdata[15:0]``), ``tuser`` is 0, and ``tlast`` is set on the last data beat only.

The output holds up to two beats in a buffer of its own, and stage 2 hands it the samples of a block in order.
``CNT_SETS`` counts a set whose every block was sent when the set's last sample enters this buffer. That is after the
bank has accepted the set's third-last beat and at most 4 clocks after it accepts the last one, so the count can rise
while the last two beats still wait for ``tready``.

Restarts and block sets
~~~~~~~~~~~~~~~~~~~~~~~

After a restart of a beam at index r, the beam's first block is the smallest k with kT >= r, and every header of
that block set carries the first-block flag. Such a block uses only spectra from r on, so the bank can seed its
series from it. The beam's blocks from then on are k, k+1 and so on, and a block that has not been sent is open once
the beam has admitted an index at or above its kT.

At the restart, with p the beam's previous admitted index (if it has one since enable), open block sets that cannot
be completed are not sent and are counted in ``CNT_DROP_RESTART``:

* When r > p, every open block set whose span ends after p is dropped. The ones whose span ends at or before p are
  complete, and the restart keeps them: they are still sent when ready.
* When r <= p, the new rows reuse the ring positions of the old ones, so every open block set of the beam is dropped,
  ready ones included, and a block set of the beam being sent is cut (see Drops).

For example, with T = 256 and 16 trials, beam 0 admits indices up to p = 1,000 and then 1,100. Block 3 (span 768 to
1,038) is open and can never be completed, so it is dropped and counted. Block 2 (span 512 to 782) is complete and is
still sent. Block 4 never opened and is not counted, and block 5 (from 1,280) is the beam's first new block, sent with
the first-block flag.

Stage 2 holds the sets that one restart keeps, per beam, and sends them before any set of the new run. They are the
restart's leftovers until the last of them has started in stage 2. A restart that comes while the previous restart's
leftovers are still there is handled like a restart to a lower index, whatever its index: a set of the beam being sent
is cut, and every open set of the beam is dropped and counted in ``CNT_DROP_RESTART``. That takes the leftovers
themselves and every set that the run in between opened, complete or not. The beam's lost range (see Errors) is
kept unless the index is lower. A restart that keeps no set leaves no leftovers. We accept this limit because leftovers last only while stage 2 is behind, normally because the bank holds
its input, and every set that it takes is counted.

A set starts in stage 2 at least one memory read before its first header is offered on ``m_axis``, and only once the
set sent before it has its last sample in the output buffer (see Drops). Seen at the ports, a restart finds the
leftovers gone when the header beat of its spectrum is accepted after the first header of the last kept set has been
offered. It finds them still there when that header beat is accepted at least 8 clocks before the bank accepts the
third-last beat of the set sent ahead of the last kept set. In between, either can happen.

For example, take T = 256 and 16 trials, with the bank holding its input from the start. Beam 0 admits 0 to 611, so
set 0 waits after its first header, set 1 is complete and block 2 is open. A gap to 700 keeps set 1, drops block 2
and starts a run whose sets 3 and 4 are complete by index 1,299, with block 5 open. A gap to 1,400 then finds set 1
not yet started. Set 0 is cut after its first block, sets 1, 3, 4 and 5 are dropped, and ``CNT_DROP_RESTART`` reads 6
(one for each of sets 0 to 5). Block 6 is the beam's first new block.

Drops
~~~~~

A block set that is not dropped at a restart is decided when it becomes ready, in this order: block
K\ :sub:`eff`/T - 1 of a mask swap is dropped (``CNT_DROP_SWAP``), and a block set whose span meets the beam's lost
range (see Errors) is dropped (``CNT_DROP_ERROR``). Otherwise it joins the ready block sets. Once sent, a set can
still be cut by overtaking, a read error, a disable, or a restart to a lower index or one that finds leftovers (see
Restarts and block sets). A cut set has sent a prefix of its trials, each block whole and exact, and the bank sees
the short set. It is counted once, in the counter of its cause, when trials of it remain. Every block set that a beam
opens ends at most once: sent (``CNT_SETS``), or dropped or cut (one drop counter). A set still open at a disable, or
whose span never completes while the block runs, is not counted. Every drop or cut also raises ``IRQ_STATUS.drop``.

Overtaking and a read error cut a set before the first trial whose windows fail. A disable or a restart cuts it after
its last begun block. A block has begun once stage 2 has offered its first sample to the output buffer. Seen at
``m_axis``, every block whose header beat has been offered has begun. Of the others, the first can have begun as
well, once the output buffer holds the last beat of the block before it, which is when the bank has accepted every
beat of that block but the last two. No later block can have begun. A disable cuts at the edge after the one at which
it takes effect, and a restart within 8 clocks after the header beat of its spectrum is accepted. For example, when
the bank stops after taking block 5 of a set up to its third-last beat, a restart to a lower index lets blocks 0 to 6
of the set out, and when the bank stops one beat earlier, blocks 0 to 5.

Disable, enable and idle
~~~~~~~~~~~~~~~~~~~~~~~~

Clearing ``CTRL.enable`` takes effect at the clock edge at which the write response is first offered. From then on every
input beat is discarded, and only headers are counted (in ``CNT_DISCARD``). A spectrum in progress ends short. The
spectra already admitted go through stage 1, the open tiles are flushed, and every write gets its response. A block set
being sent is cut after its last begun block (see Drops), and the rest of it is counted once in
``CNT_DROP_DISABLE``. No other block set starts. ``STATUS.idle`` rises, and ``IRQ_STATUS.idle`` is set, when the FIFO
and stage 1 are empty, no tile is open, no block is being sent and no memory transaction is outstanding. Note that a
bank that never takes the begun blocks holds idle low, and only the bank or a reset can end that.

A write that sets ``CTRL.enable`` while idle is checked against the plan (see Plan tables) and, when accepted, clears
idle, clears ``STATUS[6:4]`` and starts every beam afresh: the next admitted spectrum of each beam restarts it, the
written-through indices, lost ranges and open block sets of the previous run are forgotten, and the first block of
each beam carries the first-block flag. A write that sets the enable while the block drains (enable clear, idle
clear) is refused with SLVERR. Setting it while already set changes nothing.

Errors
~~~~~~

=================================== ==================================================================================
event                               outcome
=================================== ==================================================================================
write response SLVERR or DECERR     counted in ``CNT_AXI_WERR``, ``STATUS[5]`` and ``IRQ_STATUS.werr`` set. The
                                    write's tile (indices 8n to 8n+7 of its beam) joins the beam's lost range. The
                                    response still counts for the written-through index. Nothing is retried.
read beat SLVERR or DECERR          counted once per burst in ``CNT_AXI_RERR``, ``STATUS[6]`` and
                                    ``IRQ_STATUS.rerr`` set. The rest of the fetch's block set is dropped and
                                    counted once in ``CNT_DROP_ERROR``.
input overflow                      spectrum discarded, ``CNT_OVERFLOW`` and ``IRQ_STATUS.overflow``, beam restarts
short, long or stray input          completed or discarded, ``CNT_SHORT`` or ``CNT_LONG``
beam out of range                   spectrum discarded, ``CNT_RANGE``
plan error                          operand read as zero, ``CNT_PLAN_ERR``
enable with a plan that does not    SLVERR, enable stays clear, ``STATUS[4]`` and ``IRQ_STATUS.plan`` set
fit
=================================== ==================================================================================

The lost range of a beam is the smallest index range that holds every lost tile of the beam. It is empty at enable,
grows with each failed write, and is emptied when a block set of the beam whose kT lies above it becomes ready, and
at a restart to a lower index. Write responses come back in order, so a failed tile is known before any block set
that reads it becomes ready, and a block set whose span meets the range is dropped when it becomes ready. A read
error never touches a block in progress, because a block starts only when its windows are cached.

Where requests meet
~~~~~~~~~~~~~~~~~~~

* The master's write and read directions are independent, and the memory may order a read and a write to different
  addresses freely. The block never reads bytes whose write has not had its response (read after write above),
  apart from a fetch that ring overtaking has already made invalid, whose data is never used, and it never has a valid
  fetch outstanding on bytes that a newer write will cover (ring overtaking above), so the order
  between the two directions never changes a sent sample.
* A mask swap request against the spectra of a block boundary: the request's clock decides K\ :sub:`eff` as given
  under Mask and fill, and the block that holds the boundary is dropped for every beam, so no sent block mixes masks.
* A register write against a running block: the registers that a running block uses (``ACTIVE``, ``OUT_OFFSET``,
  ``OUT_SHIFT``, ``FILL``, the bases and the plan) are writable only while idle. The mask window changes only the
  inactive bank, and a swap request follows its own rule. A counter clear loses the events of its own clock.
* A header and a disable in the same clock: a header accepted before the edge of the disable is handled as enabled.

Latency
~~~~~~~

Block k of beam b becomes ready once the tile holding spectrum kT + T + A - 2 has closed, which needs the spectrum
with index 8 floor((kT + T + A - 2) / 8) + 7. When the bank takes every beat at once, every write response and read
beat returns within L clocks, and no other block set is being sent or is ready ahead of it, the first header of the
set is offered within

  2 * (``FDMT_BEAMS`` + 1) * (``PLAN_ROWS[0]`` + 64) + S * ``CACHE_BEATS`` + 8 L + 4,096 clocks

of the clock at which that spectrum is complete, which is the acceptance of its last data beat, or of the header that
ends it short. The first term allows for stage 1 and the tile writes of that spectrum and of up to ``FDMT_BEAMS``
spectra ahead of it in the input FIFO, a short one held in the place beyond ``FDMT_BEAMS`` among them. With L = 100
this is 52,182 clocks in the large build at F = 2,264 and 6,080 in the small one at F = 419 (its largest
``PLAN_ROWS[0]``). Each block set sent ahead of it adds its own sending time. A block takes at least T/4 + 1 beats
and the sum produces one sample a clock, so a set takes about A (T + 4) clocks.

FDMT registers
~~~~~~~~~~~~~~

The register rules of the bank hold here too: 32-bit registers at 4-byte aligned addresses, address bits 1:0 ignored,
partial strobes updating only the strobed bytes, bits outside a register's fields ignored on write and read as zero,
SLVERR with no change for an unmapped address, a write to a
read-only register or a refused write (reads of unmapped addresses return zero), reads without side effects, and a
free order between a read and a write in the same clock. "Idle" means ``STATUS.idle`` is set.

========= ====================== ====== ============ =======================================================================
address   name                   access reset        fields
========= ====================== ====== ============ =======================================================================
0x000     ``ID``                 RO     build        ``[31:16]`` 0x4644, ``[15:8]`` 1 for the large build, ``[7:0]`` 1
0x004     ``SIZE0``              RO     build        ``[7:0]`` beams, ``[23:8]`` channels
0x008     ``SIZE1``              RO     build        ``[15:0]`` trials, ``[31:16]`` block length T
0x00C     ``SIZE2``              RO     build        ``[7:0]`` K, ``[15:8]`` sub-bands, ``[31:16]`` ``CACHE_BEATS``
0x010     ``CTRL``               RW     0            ``[0]`` enable; ``[1]`` swap request (write 1, reads the pending bit);
                                                     ``[4]`` write 1 to clear every counter (reads 0)
0x014     ``STATUS``             RO     0x1          ``[0]`` idle, ``[1]`` active mask bank, ``[2]`` swap pending, ``[3]``
                                                     enabled, ``[4]`` plan refused, ``[5]`` write error, ``[6]`` read error
0x018     ``ACTIVE``             RW     build        ``[3:0]`` active beams (1 to beams), ``[26:16]`` trials per beam (1 to
                                                     trials); writable only while idle, out-of-range refused
0x01C     ``OUT_OFFSET``         RW     0            ``[23:0]`` offset subtracted from every sum; writable only while idle
0x020     ``OUT_SHIFT``          RW     0            ``[4:0]`` right shift of the difference; writable only while idle
0x024     ``FILL``               RW     0            ``[7:0]`` value of masked and missing channels; writable only while idle
0x028     ``BASE_LO``            RW     0            ``[31:12]`` bits 31:12 of the row store base; writable only while idle
0x02C     ``BASE_HI``            RW     0            bits 63:32 of the row store base; writable only while idle
0x030     ``PLAN_INDEX``         RW     0            ``[19:16]`` table, ``[15:0]`` entry; writable only while idle
0x034     ``PLAN_DATA``          WO     \-           plan entry (see Plan tables), reads 0; writable only while idle
0x038     ``PLAN_WINDOW``        RW     0            ``[15:0]`` most window beats of the plan; writable only while idle
0x040     ``PLAN_ROWS[m]``       RW     0            rows of level m at 0x040 + 4m, m = 0 to K, ``[15:0]``; writable only
                                                     while idle
0x060     ``IRQ_ENABLE``         RW     0            one bit per ``IRQ_STATUS`` bit
0x064     ``IRQ_STATUS``         W1C    0            ``[0]`` plan refused, ``[1]`` werr, ``[2]`` rerr, ``[3]`` drop, ``[4]``
                                                     overflow, ``[5]`` idle reached
0x100     ``CNT_SPECTRA``        RO     0            spectra admitted
0x104     ``CNT_RESTART``        RO     0            beam restarts
0x108     ``CNT_GAP``            RO     0            admitted spectra not one above their beam's previous index
0x10C     ``CNT_SHORT``          RO     0            short spectra
0x110     ``CNT_LONG``           RO     0            long spectra and runs of stray data beats
0x114     ``CNT_RANGE``          RO     0            spectra discarded for a beam at or above ``ACTIVE.beams``
0x118     ``CNT_DISCARD``        RO     0            spectra discarded while disabled (headers)
0x11C     ``CNT_OVERFLOW``       RO     0            spectra discarded for a full input FIFO
0x120     ``CNT_SETS``           RO     0            block sets sent whole
0x124     ``CNT_DROP_RESTART``   RO     0            block sets dropped or cut by a restart
0x128     ``CNT_DROP_SWAP``      RO     0            block sets dropped at a mask swap
0x12C     ``CNT_DROP_OVERTAKE``  RO     0            block sets dropped or cut by ring overtaking
0x130     ``CNT_DROP_ERROR``     RO     0            block sets dropped for a lost tile or cut by a read error
0x134     ``CNT_DROP_DISABLE``   RO     0            block sets cut by a disable
0x138     ``CNT_SATURATE``       RO     0            output samples clamped
0x13C     ``CNT_PLAN_ERR``       RO     0            rows and output samples with an operand read as zero by a plan error
0x140     ``CNT_AXI_WERR``       RO     0            write responses with SLVERR or DECERR
0x144     ``CNT_AXI_RERR``       RO     0            read bursts with an error on any beat
0x400     ``MASK[w]``            RW     0            channels 32w to 32w+31 of the inactive mask bank at 0x400 + 4w, w = 0
                                                     to N\ :sub:`f`/32 - 1; refused while a swap is pending
========= ====================== ====== ============ =======================================================================

``ACTIVE`` resets to the build's beams and trials (0x04000008 in the large build, 0x00100002 in the small one).
``PLAN_ROWS`` addresses above level K and ``MASK`` addresses from N\ :sub:`f`/32 on are unmapped. Counters are 32
bits and saturate, and a counter event in the same clock as a write of ``CTRL[4]`` is lost because the clear wins.
``STATUS[4]`` to ``STATUS[6]`` stay set until an accepted enable clears them. ``IRQ_STATUS`` bits are set by their
events and cleared by writing 1, and an event in the same clock as the clearing write leaves the bit set. ``irq`` is
the OR of ``IRQ_STATUS & IRQ_ENABLE``.

A ``CTRL`` write is handled as a whole: when its enable bit is refused, its swap and clear bits are ignored as well.
The enable is the only bit that a refusal concerns, so a write with ``[0]`` clear is never refused.
