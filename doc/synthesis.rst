Synthesis and layout
====================

Both builds are synthesized whole at the slow corner of ASAP7 (regular threshold cells, SS libraries) against one
clock of 2,604 ps, with the constraints in ``syn/mfb.sdc``. ``make synth`` runs the small build and
``make synth SYNTH_BUILD=large`` the large one. The units of ``mfb_top`` are kept as modules, so that the cell report
counts each one, while timing is still done over the whole block. The run writes its reports and a file of tables
(``tables.rst``) into ``build/synth/<build>/mfb_top``, and the tables below are copied from there.

The figures up to the layout section are from synthesis, before layout. Two timing figures come out of a run. The synthesis summary
estimates the layout (wire loads, clock tree, port buffers) and says whether the clock is met. The timer then times
the written netlist with wires estimated from the cell area and with high-fanout nets not yet buffered, which is the
stricter of the two, and its slacks are the ones in the tables. A path with negative slack there is pipelined in the
RTL. The clock is never relaxed.

Constraints
-----------

The clock ``clk`` has a period of 2,604 ps (384 MHz). Setup keeps 50 ps of uncertainty for jitter and skew. Hold
keeps 10 ps, because a hold check launches and captures on the same edge and jitter drops out of it.

Every port meets a neighbour, whether it is a port of a block or of a unit laid out alone, and all port delays come
from one model of that neighbour. It runs on ``clk`` behind a clock tree of 80 ps (about what the unit layouts
build), its fastest clock-to-output is 30 ps (DFFHQNx1 at the fast corner, lightly loaded), a flop behind its tree
needs 8 ps of hold, and its logic between a flop and the port takes at most a third of the period.

An input therefore changes no earlier than 110 ps after the edge (tree plus clock-to-output) and settles by 868 ps.
An output drives the input of the next unit, so it must hold until 110 ps and settle by 868 ps, which is exactly what
that input assumes. The 110 ps also covers the 88 ps of hold that a flop behind the neighbour's tree needs. The timer
adds the clock uncertainty to the output delays, so the SDC gives them as -100 ps and 1,686 ps to check these two
instants. Every input is driven by a BUFx2 and every output carries 2 fF, about three gate inputs and a short wire.

====================  ===============  =============  =========================================
port group            earliest change  latest settle  in ``syn/mfb.sdc``
====================  ===============  =============  =========================================
every input but clk   110 ps           868 ps         input delay min 110, max 868, BUFx2 drive
every output          110 ps           868 ps         output delay min -100, max 1,686, 2 fF
====================  ===============  =============  =========================================

The reset ``rst_n`` enters each block through the two-flop synchronizer (``mfb_rst_sync``), which takes it
asynchronously. At the block's top the SDC sets a false path from ``rst_n`` to the synchronizer's own asynchronous
pins, because the second flop absorbs the metastability of the first. Every unit gets the synchronized reset at its
``rst_n`` port. A flop of the synchronizer drives it from behind a tree like the unit's own, so it has the delays of
every other input, and the layout times its release by the recovery and removal checks of every flop with an
asynchronous clear or set. OpenSTA makes these checks when ``sta_recovery_removal_checks_enabled`` is set, which is
its default, and the layout checks set it anyway.

A unit laid out alone has one more exception. A path straight from an input to an output (a ready that follows the
next unit's ready, for example) would have to fit between 868 ps and 868 ps, so its setup is not checked there. The
block's synthesis times such a path whole, from flop to flop. Its hold is still checked, and it holds because the
input changes no earlier than the output must.

Results
-------

The figures below are from one run of each build on the tree with the fifth round of cuts (see Timing cuts), and
both runs meet the clock in the synthesis summary and at the timer.

The small build (``make synth``) has 384,396 cells, 62,578 square microns and 92,648 flops. The synthesis summary
meets the clock with 55 ps to spare (in ``mfb_clus``, from a copy of the fold pick through the union's best-member
compare into a table entry), and the timer meets it with 102 ps to spare on its worst path (in ``mfb_norm``, from a
strided pair into the collector's spread).

============  =======  ==========  ======  ==========  ================  =============
unit          cells    area (um2)  flops   RAM macros  worst slack (ps)  cells on path
============  =======  ==========  ======  ==========  ================  =============
mfb_rst_sync  4        1           2       0           2413              1
mfb_ingest    2,906    889         756     2           682               15
mfb_ctx       6,870    991         1,416   0           534               17
mfb_dec       974      157         267     0           513               24
mfb_norm      72,542   11,368      23,009  0           102               64
mfb_fir       51,765   7,723       9,927   0           236               60
mfb_sel       1,088    178         417     0           1410              14
mfb_peak      21,422   3,404       6,513   0           561               28
mfb_time      3,552    551         1,060   0           729               35
mfb_clus      166,302  28,244      33,802  13          129               59
mfb_topk      9,762    1,460       2,680   0           239               21
mfb_coin      30,651   5,087       8,765   6           276               35
mfb_out       9,455    1,443       2,597   0           503               44
mfb_regs      3,008    468         633     0           572               27
whole block   384,396  62,578      92,648  21          102
============  =======  ==========  ======  ==========  ================  =============

The large build (``make synth SYNTH_BUILD=large``) has 609,649 cells, 143,857 square microns, 134,474 flops and 109
RAM macros. The summary meets the clock with 67 ps to spare (in ``mfb_clus``, on the same fold path as in the small
build), and the timer meets it with 37 ps to spare on its worst path (in ``mfb_coin``, from the compared list's header
into the pass's set-index window, ``u_coin.u_pass.ahead_lo_s2``).

============  =======  ==========  =======  ==========  ================  =============
unit          cells    area (um2)  flops    RAM macros  worst slack (ps)  cells on path
============  =======  ==========  =======  ==========  ================  =============
mfb_rst_sync  4        1           2        0           2412              1
mfb_ingest    2,872    886         758      2           369               24
mfb_ctx       6,871    993         1,413    0           593               27
mfb_dec       1,185    186         317      0           386               27
mfb_norm      86,085   13,359      26,801   0           93                62
mfb_fir       210,476  31,480      38,961   0           125               62
mfb_sel       2,423    392         987      0           1384              14
mfb_peak      46,402   7,394       13,774   0           247               38
mfb_time      3,558    555         1,076    0           446               35
mfb_clus      176,021  64,291      32,727   45          101               49
mfb_topk      12,898   2,333       2,353    6           165               36
mfb_coin      44,256   19,460      11,271   56          37                39
mfb_out       9,482    1,446       2,597    0           466               44
mfb_regs      3,003    468         633      0           526               29
whole block   609,649  143,857     134,474  109         37
============  =======  ==========  =======  ==========  ================  =============

Cell counts hold every cell of the unit, flops and macros included. The area is the cell area before layout and
includes the RAM macros. The worst slack is the timer's, and the last column counts the logic cells on the unit's
worst path, without its launch flop. ``mfb_regs`` is the AXI4-Lite slave and register file alone, and its control and
counters (``mfb_regs_ctrl``, ``mfb_regs_count``) are counted in the whole block. In both builds the port-to-port
report finds no path.

Slack in the layout estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This release asks every unit whose RTL changed since release 1.2 (``mfb_fir``, ``mfb_sel``, ``mfb_peak``,
``mfb_time``, ``mfb_clus``, and ``mfb_topk`` for its launch flop) to keep at least 100 ps in the layout estimate. The
summary of a whole-block run names only its four latest register-to-register paths, which ``tables.rst`` lists with
their units, so a unit outside that list is known only to keep at least the fourth path's slack. In both final runs all
four paths are in ``mfb_clus``. In the small build they run from a copy of the fold pick into table entries (55 to
63 ps), and in the large build three of them do (67 to 79 ps) and one runs from the table's closing flags into the
candidate FIFO's count (77 ps). The clustering unit misses the target, and the runs give the other units' margins only
as at least 55 ps (small) and 67 ps (large).

Each changed unit was therefore also synthesized alone (``make synth-mfb_fir`` and so on, with ``SYNTH_BUILD=large``
for the large build) on the same RTL. Such a run times the unit's ports against the delays of ``syn/mfb.sdc``, and its
wires are those of a die of the unit's own size, so its register-to-register slack is close to, but not the same as,
that inside the block.

========  =====  ====================  ==================================================================
unit      build  register to register  worst path from an input port
========  =====  ====================  ==================================================================
mfb_fir   small  140 ps                397 ps
mfb_sel   small  1,648 ps              925 ps
mfb_peak  small  631 ps                122 ps (``sel_slot_bank`` into the look-back)
mfb_time  small  750 ps                793 ps
mfb_topk  small  646 ps                675 ps
mfb_fir   large  98 ps                 170 ps
mfb_sel   large  1,565 ps              955 ps
mfb_peak  large  424 ps                7 ps (``sel_slot_level`` into the look-back)
mfb_time  large  760 ps                752 ps
mfb_topk  large  13 ps                 937 ps
========  =====  ====================  ==================================================================

Alone, the large build's ``mfb_topk`` keeps only 13 ps from the launch flop through the sorter's input multiplexer
and its first compare, and the large ``mfb_fir`` keeps 98 ps from the coefficient bank bit into the products. Inside
the whole block neither is among the four latest paths, so each keeps at least 67 ps there, and the timer gives them
165 and 125 ps. The large ``mfb_peak`` input path is an input port with a third of the period of delay, which a flop of
``mfb_sel`` drives inside the block. It matters only for the unit's own layout, which uses the same port delays.

Since release 1.0 the clustering unit, the normalizer and the top-K unit have changed (see Timing cuts, Area and Top-K
below). The table compares them with release 1.0, whose figures are those that this document gave for it. Its columns
marked now are from the release 1.1 runs, on the tree with all three changes and before the coincidence unit (354,256
cells small and 617,432 large). A rerun of ``make synth SYNTH_BUILD=large`` on the release 1.0 tree gave the same
large-build figures (787,032 cells, -49 ps), and the small build's were not run again. The timer's slack of the
normalizer's slice products, read from the list of endpoints of runs with the new normalizer, went from 18 to 290 ps
in the large build and from 26 to 327 ps in the small one.

===========  =====  ============  ===========  =================  =================  ==================================
unit         build  cells in 1.0  cells now    slack in 1.0 (ps)  slack now (ps)     make target
===========  =====  ============  ===========  =================  =================  ==================================
mfb_clus     small  241,956       168,172      245                193                ``make synth``
mfb_norm     small  72,283        72,711       26                 110                ``make synth``
mfb_topk     small  20,657        9,830        83                 104                ``make synth``
whole block  small  438,355       354,256      26                 104                ``make synth``
mfb_clus     large  300,929       228,860      -49                169                ``make synth SYNTH_BUILD=large``
mfb_norm     large  85,261        85,111       18                 66                 ``make synth SYNTH_BUILD=large``
mfb_topk     large  111,207       13,066       384                166                ``make synth SYNTH_BUILD=large``
whole block  large  787,032       617,432      -49                66                 ``make synth SYNTH_BUILD=large``
===========  =====  ============  ===========  =================  =================  ==================================

The clustering unit's area went from 40,084 to 27,892 square microns in the small build and from 93,996 to 68,709 in
the large one, and its flops from 41,416 to 29,957 and from 48,212 to 37,825.

Coincidence unit
~~~~~~~~~~~~~~~~

``mfb_coin`` adds 30,697 cells and six macros to the small build and 44,432 cells and 56 macros to the large one. Its
key store stays in flops in the small build (32 keys of 128 bits, exactly 4,096 bits), and its record store is six
32x46 register files. In the large build the key store (512 x 128 bits) is 16 64x64 register files, the record store
(512 x 256 bits) 32 and the mask store (512 x 9 bits) eight, which is 12,842 of the unit's 19,453 square microns.
Both stores are built 512 slots deep so that no read can pass their end, while only 272 records are ever held, so
three of the eight rows of macros in the record and mask stores (15 macros) are never written.

The unit's worst path at the timer differs between the builds. In the small build it is the set-index window's low
subtract in the pass (``u_coin.cmp_header[2]`` into ``u_coin.u_pass.ahead_lo_s2[32]``, 257 ps), which synthesis
builds as a ripple of 33 full adders. In the large build it is the record store's read address stepping by one
(``u_coin.u_emit.emit_rd_addr[0]`` into ``emit_rd_addr[8]``, 58 ps), where the address drives the 40 macros of the
record and mask stores and the timer sees one unbuffered inverter with 43 loads take 1.4 ns. Placement buffers that
net, and the unit's own layout (below) meets setup with 618 ps (small) and 646 ps (large) at the slow corner. The
counters' worst path in the small build starts in ``mfb_coin`` (``u_coin.cnt_drop[0]`` into a counter of
``mfb_regs_count``, 464 ps).

Compared with the release 1.1 runs, the small build gained 35,992 cells. The coincidence unit is 30,697 of them, and
most of the rest (4,362) is in ``mfb_clus``, whose RTL did not change. The worst slack at the timer went from 104 to
38 ps (small, ``mfb_topk`` both times) and from 66 to 36 ps (large, ``mfb_norm`` both times). Neither unit changed,
and the worst paths move by up to about 100 ps from run to run (see Timing cuts), so these margins are run-to-run
variation.

Timing cuts
-----------

The first runs missed the clock at the timer in most units, and four rounds of cuts were made in the RTL. The first
took the normalizer's scaling product, the time unit's upper index half and the register file's tail step into stages
of their own. The second split the normalizer's slice sum over two stages, formed the tau refinement's denominator
over two stages and registered the clustering fold's pick. The third and fourth are in the tables above, and the
fourth came after release 1.0.

* The filter's 12 by 17 bit multiply is cut into three partial products, of two six-bit slices of the sample and of
  its signed top, which are registered and added in the next stage. This adds a clock to the filter's latency. Cutting
  the sample in two halves did not help (-80 ps in a run of the unit alone), because synthesis spends the time that
  the split frees on a smaller and slower multiplier, and cutting the coefficient in two met the clock by only 73 ps.
  The unit grew from 39,452 to 51,450 cells in the small build and from 157,480 to 210,661 in the large one.
* The clustering table's first fold pick is shortened, and its match moved into a module of its own
  (``mfb_clus_match``).
* The time unit stamps the time of arrival with a 23-bit low add. Each bank keeps its upper index stepped by one both
  ways, formed over two clocks, and the last stage only picks one of the three by the offset's sign and the low carry.
* The peak detector forms the vertex value's bend and slope terms as two partial products each, and every step of
  the tau refinement's divide takes two clocks. Its latency grows from 17 to 21 clocks.
* The normalizer registers the operands of its smoothed update before the baseline step, and the scaling, the k-sigma
  sums and the update start from flops instead of from the level and bank mux of the loaded statistics.

The fourth round closed the two paths that release 1.0 left.

* The large build's clustering table missed the clock by 49 ps from the trace's word index
  (``u_trace.trace_word_index[3]``) into a table entry (``u_table.g_entry[0].entry_q[387]``), through a 64-way read
  of the entries' window slots, a 32-bit compare and the entry's write enable. A delivered word now reads its slot
  in one clock and writes the union in the next, and the table's times became 12-bit offsets (see Area below).
* With that path cut, one run of the large build missed by 65 ps from the open set's beam (``u_clus.set_beam[1]``)
  through the per-beam carry count, the drain's decision and the carry address into the carry store's macros, where
  the netlist as written drives 18 macro pins from one gate. The open set's count now has a register of its own and
  the address is chosen by the state.
* The load into the table's match stage registers the offset alone, and the link bounds and the near test are formed
  in the match stage. In one run the synthesis estimate met the clock by only 6 ps on the old load.
* The normalizer's slice product (``u_norm.u_scale.scale_recip_s2[19]`` into ``scale_low_high_s3[23]``) had 26 ps
  (small) and 18 ps (large) to spare, because one reciprocal bit drove 32 loads without a buffer. The difference and
  the reciprocal are now registered once for each row of partial products that reads them, in a block with the
  ``keep`` attribute so that synthesis does not join the copies again. The products are the same.

The fifth round came after the saturation flag and the owner forest, when the large build missed the clock at the
timer by 24 ps in ``mfb_topk`` and the layout estimate kept 10 ps (small) and 61 ps (large) in ``mfb_clus``. Both cuts
only add registers that hold a decode or a copy of existing ones, so every unit behaves as before, clock for clock.

* ``mfb_topk`` decoded its launch state (``topk_state == ST_LAUNCH``) straight into the select of all 496 input bits
  of the large build's sorter. The launch now has a flop of its own (``topk_launch``), set on the clock that enters
  that state. The unit's worst path at the timer went from -24 to 165 ps (large) and from 61 to 239 ps (small).
* In ``mfb_clus`` the candidate's level and time each fed a compare in all 64 entries, and every bit of the fold pick
  selected a whole entry for the union, so the timer saw long unbuffered nets at the head of the match and of the
  entry multiplexer. Each group of eight entries now reads its own copy of the level and time (``level_copies_s1``,
  ``rel_copies_s1``), and each quarter of the entry multiplexer its own copy of the pick (``pick_copies_s2``). The
  copies are kept by attribute like the normalizer's, and the unit's checker asserts that each one holds the value of
  the register it stands in for. The unit's worst path at the timer went from 54 to 129 ps (small) and from 167 to
  101 ps (large), and the estimate's worst from 10 to 55 ps (small) and from 61 to 67 ps (large).

Two other attempts were taken back. Writing the table's picks of the lowest and highest set bit and the union's
104-bit key compares as log-depth trees, in place of ``bits & (~bits + 1)`` and ``>=``, let synthesis rebuild them as
chains of OR gates behind unbuffered fan-out, and the timer then missed the clock in ``mfb_clus`` by 200 ps (small) and
118 ps (large), from the update stage's link flag into the fold pick. Copies of the filter's coefficient bank bit, one
for each template and group of eight taps, were meant for the 98 ps that the large filter keeps when synthesized alone
(see Results). In the small run with them the fold's next pick (``u_table.fold_left_s2`` into ``pick_copies_s2``, a
ripple of 64 cells that synthesis chose for ``bits & (~bits + 1)``) came out 0.3 ps short at the timer, where the run
before had 129 ps, so the copies were taken back and the large build was not run with them.

The clustering table therefore still has less than the 100 ps that this release asks for in the estimate, on the
fold's path from a copy of the pick through the entry multiplexer and the union's best-member compare (S/N, the 68-bit
ToA, trial, level and template) into the target entry. Cutting it needs the picked entry a clock earlier, with the
table's pending write forwarded into it, or a shorter best key, with the ToA kept as an offset from the set's index
like the table's other times. Both change the fold and were not done.

The fold's next pick was a single ripple of 64 cells, and with the registered ports of Unit layouts below the timer
found it 46 ps short (``u_table.fold_left_s2[63]`` into ``pick_copies_s2[0]``, ``make synth``). The highest set bit
is now taken in each half of the table on its own, and the upper half's pick is used when it holds a bit. That is the
same function built as two ripples of 32 cells side by side, so the fold picks the same entries in the same clocks. In
the next run of the same target the path kept 349 ps at the timer.

The worst paths move between runs, because any change of the text draws the cells anew, and slacks of the same path
differ by up to about 100 ps from run to run.

Area
----

The clustering table matched each candidate against the window slots of all 64 entries with 768 subtractions of 32
bits. Every candidate of a block set lies within -1,055 and 1,023 raw samples of the set's index in the large build
(-264 and 255 in the small one), a bound that follows from the time-of-arrival rule (``doc/design.rst``, Relative
times). The table now keeps 12-bit offsets (10-bit in the small build), its window slots hold clamped link bounds,
and the match is 384 compares of 12 bits. The member log and the trace regions hold the same offsets, which shrank the
log word from 74 to 34 bits (30 small) and the trace word from 80 to 40 bits (36 small), and so four of the log's
and four of the trace regions' macros in the large build and two and two in the small one. The entries went from
35,200 to 24,960 flop bits in the large build. Every list, record, trigger and counter is the same as before, as the
unit and top-level tests check against the reference models.

Member log owners
~~~~~~~~~~~~~~~~~

The member log kept one owner tag per word in flops (valid, carried and a 6-bit table index or carry slot, 8,192 bits
in the large build), and every fold and every drained entry compared and rewrote all 1,024 of them in parallel. The
owners now form a forest in RAM (``doc/design.rst``, Recorded members), whose links only point to lower addresses, so
one pass in address order at the close of a set resolves them with one lookup a word and no search. A word costs
17 bits of RAM (a 10-bit owner and a 7-bit fate, 8 and 7 bits in the small build) and one flop bit for its dropped
flag, and 64 names and 64 carried roots of 11 bits (9 small) stay in flops. The pass needs a read and a write of the
fate RAM besides the word's own reads, so the copy at the close of a set takes two clocks a word instead of one.

=========  =====  =========  =========  =========  =========  ======  ======  ======  ======  ==========  ==========
unit       build  cells      cells      area       area       flops   flops   macros  macros  slack (ps)  slack (ps)
                  before     after      before     after      before  after   before  after   before      after
=========  =====  =========  =========  =========  =========  ======  ======  ======  ======  ==========  ==========
mfb_clus   small  172,534    177,293    28,222     29,023     29,957  33,221  13      13      118         114
mfb_clus   large  225,600    167,727    68,443     63,313     37,825  32,126  37      45      138         202
=========  =====  =========  =========  =========  =========  ======  ======  ======  ======  ==========  ==========

The before columns are the release 1.2 runs, which ``make synth SYNTH_BUILD=large`` repeated on that tree with the
same figures. The after columns are one run of each build on the tree with the forest and nothing else changed. In
the large build the owner and fate RAMs are four 256x32 macros each, and the unit lost 57,873 cells and 5,130 square
microns, most of it the tags' 2,048 comparators and their write logic. In the small build both arrays hold under
4,096 bits and stay in flops inside the wrapper, so the unit grew by 4,759 cells and 801 square microns there. That
large run missed the clock at the timer in ``mfb_topk`` (-227 ps, ``topk_state[1]`` into ``u_sort.sort_work[412]``),
whose RTL did not change and which had 138 ps in the release run. A later small run found the owner RAM's write
address, which came from the fold's name lookup and compare, 239 ps short in front of the flop array's read
multiplexer, so that write is now registered (one clock later for logs and folds alike, which keeps them apart).

Saturation flag
~~~~~~~~~~~~~~~

The saturation flag adds a rail compare per window tap in ``mfb_fir``, one bit through ``mfb_sel``, two look-back bits
per level and bank in ``mfb_peak``, a bit in the event bundle and one in every clustering entry and carry word. The
event bundle grew to 193 bits, so the candidate FIFO keeps the flag in a one-bit array of flops beside its three
register file macros. The table gives the units it touched, from the release 1.2 run and from one run of each build on
the final tree (forest, registered owner write and flag).

=========  =====  =========  =========  =======  =======  =======  =======  ==========  ==========
unit       build  cells      cells      flops    flops    macros   macros   slack (ps)  slack (ps)
                  release    final      release  final    release  final    release     final
=========  =====  =========  =========  =======  =======  =======  =======  ==========  ==========
mfb_fir    small  51,373     51,722     9,919    9,927    0        0        236         235
mfb_sel    small  1,078      1,089      415      417      0        0        1405        1404
mfb_peak   small  21,306     21,384     6,474    6,513    0        0        405         538
mfb_time   small  3,526      3,554      1,056    1,060    0        0        626         629
mfb_clus   small  172,534    178,667    29,957   33,442   13       13       118         54
mfb_fir    large  210,287    210,870    38,952   38,961   0        0        125         125
mfb_sel    large  2,415      2,421      984      987      0        0        1384        1384
mfb_peak   large  46,424     46,500     13,727   13,774   0        0        241         200
mfb_time   large  3,552      3,551      1,072    1,076    0        0        586         586
mfb_clus   large  225,600    180,227    37,825   32,351   37       45       138         167
=========  =====  =========  =========  =======  =======  =======  =======  ==========  ==========

The small build's final run meets the clock (whole block 396,620 cells, 63,366 square microns, 92,287 flops and 54 ps
at the timer). The large build's final run (614,662 cells, 144,168 square microns, 134,097 flops and 109 macros) meets
it in the synthesis summary with 61 ps to spare but misses it at the timer by 24 ps in ``mfb_topk`` (``topk_state[1]``
into ``u_sort.sort_work[443]``), the unit that missed in the forest's run above. Its RTL did not change, a run on the
tree before the candidate FIFO's one-bit array gave it 112 ps, and it had 138 ps in the release run, so the path sits
at the edge of the run-to-run spread and needed a cut of its own, which the fifth round of Timing cuts made. The large
clustering unit's cells in the final run are 12,500 above the forest's run. The flag itself adds two flop bits to each
of the 64 entries, and most of the rest is the spread between runs, since the run before the FIFO change gave 179,347.
The clustering unit's worst path there is the table's fold pick from the match stage (``u_table.cand_best_s1[98]``
into ``u_table.fold_pick_s2[29]``), the same path as in the release run, which neither change touched. Its slack went
from 118 to 54 ps, within the run-to-run spread, and the new logic's own paths keep more than 190 ps (the trace's open
delta, 194 ps, is the nearest).

Flops and RAM macros
--------------------

An array that is read one word a clock and holds more than 4,096 bits sits behind a RAM wrapper (``mfb_ram_sp``,
``mfb_ram_1r1w``), which tiles it from the platform's macros. A smaller one stays in flops inside the wrapper. The
macros have simulation models of their own in ``rtl/macros``, which the testbenches and the gate-level runs use and
synthesis replaces with the library cells.

=======================  ===============  ======================================  ==================================
array                    unit             words                                   read
=======================  ===============  ======================================  ==================================
sample FIFO              ``mfb_ingest``   64                                      one word a clock
candidate FIFO           ``mfb_clus``     64                                      one word a clock
carry store              ``mfb_clus``     64 a beam                               one entry a clock, at a set's ends
member log               ``mfb_clus``     one a trial (256 small, 1,024 large)    one word a clock
log owners and fates     ``mfb_clus``     one a log word                          one word every other clock, at a close
trace regions            ``mfb_clus``     one a trial and beam                    one word a clock, in trial order
record store             ``mfb_topk``     32 of 256 bits (large)                  one record a clock
key store                ``mfb_coin``     512 of 128 bits (large)                 one key a clock, in a compare pass
record store             ``mfb_coin``     32 (small) or 512 (large) of 256 bits   one record a clock
mask store               ``mfb_coin``     512 of 9 bits (large)                   one mask a clock, beside its record
=======================  ===============  ======================================  ==================================

The small build holds 21 macros (five 128x64 and five 256x32 RAMs, five 64x64 and six 32x46 register files) and the
large build 109 (eight 2048x39 and thirty-four 256x32 RAMs, 61 64x64 and six 32x46 register files), eight of them the
member log's owner and fate RAMs. The coincidence
unit has six of the small build's and 56 of the large build's. The small build's top-K record store (2,048 bits), the
coincidence key store (4,096 bits) and mask store (288 bits) stay in flops. The carry store, the member log and the
trace regions are single-ported because each is either written or read at any one time. The owner and fate RAMs are
single-ported too, because the owners are written during a set and both are only read in the pass at its close,
which spaces its words two clocks apart.

Every other array over 4,096 bits is read in parallel every clock and stays in flops. The figures are the flop bits
that synthesis kept, from its register record of the large build.

=============================================  ==========  =============================================
flop array                                     large bits  why flops
=============================================  ==========  =============================================
clustering table entries                       25,088      every entry is matched against each candidate
normalizer sort network levels                 12,442      pipeline registers of the 32-input network
filter adder tree sums                         6,614       pipeline registers of the adder trees
filter products                                6,496       pipeline registers after the multipliers
filter coefficient banks                       6,144       every tap of both banks is read every clock
filter delay lines                             5,952       every tap is read every clock
=============================================  ==========  =============================================

Units out of proportion
-----------------------

Two units hold far more logic than their throughput asks for.

* ``mfb_clus`` is 166,302 cells in the small build and 176,021 in the large one (43% and 29% of the block). The
  serial fold replaced the merge tree, whose nodes held 27,528 flop bits, so the unit shrank from 376,503 cells in the
  small build, the relative times took it down from 241,956, and the owner forest took the large build's down from
  225,600 (see Area). Most of what is left is the table's entries, their 64-way multiplexers and parallel match.
* ``mfb_norm`` is 72,532 cells and 23,009 flops in the small build (85,982 and 26,801 in the large one). Its 32-input
  sort network is pipelined at every level, yet it sorts only twice per level and series block, twelve times in
  some 2,000 clocks in the large build. A network that reuses one level of compare-exchange cells over several clocks
  would do.

Top-K
-----

In release 1.0 the top-K unit carried the whole member key (S/N, ToA, trial, level and template, 110 bits) through a
bitonic sort and merge with a register after every level. Only one group is ever in the networks, so we folded both
onto a single register each and a shared level of K/2 comparators, and the key is now the S/N and a rank of
log2(K) + 1 bits that orders equal S/N by closing order (see the Top-K and lists section of the interface
specification). The sort and merge take as many clocks as before. The figures before are those of the unit tables
above, and the figures after are from ``make synth`` and ``make synth SYNTH_BUILD=large`` on the folded unit, one run
of each.

========  ===========  ===========  =========  =========  ===============  ===============  ================
build     cells 1.0    cells now    flops 1.0  flops now  area 1.0 (um2)   area now (um2)   worst slack now
========  ===========  ===========  =========  =========  ===============  ===============  ================
small     20,657       9,769        5,727      2,679      3,106            1,449            177 ps
large     111,207      13,050       30,448     2,352      17,152           2,353            217 ps
========  ===========  ===========  =========  =========  ===============  ===============  ================

Most of what is left in the small build is the record store, whose 2,048 bits stay in flops. In the large build the
record store is six register file macros, which the area includes. The other units were synthesized in the same runs
from unchanged RTL. Their cells differ from the tables above by at most 2.3% (``mfb_clus``) and their worst slacks by
up to 470 ps, which is the run-to-run spread of synthesis described under Timing cuts. In those runs the whole block
came to 432,820 cells in the small build and 683,313 in the large one. The timer's worst path was the normalizer's
scaling product in both, and it missed the clock by 117 ps (small) and 32 ps (large), while the large build's
``mfb_clus`` met it by 160 ps. Those runs had the normalizer and the clustering unit of release 1.0, before the
normalizer's operand copies and the fourth round of cuts.

Port to port
------------

No path may run from an input port to an output port. The synthesis run times every path from ``all_inputs`` to
``all_outputs`` of the flat netlist (``port_to_port.txt`` in the run folder). In both builds the report says that no
path is found, now that ``s_axis_tready`` comes from a flop.

Layout
------

The block is far past the 40,000 cells that a layout run takes whole, so ``make pnr`` lays it out unit by unit, in
both builds and at full size. Each unit is synthesized alone with the block's constraints, placed and routed under
OpenROAD-flow-scripts with ``syn/layout/config.mk`` at the slow (WC) and fast (BC) corners of ASAP7, and proved equal
to its RTL by the equivalence checker. ``PNR_BUILD`` picks the build and ``PNR_UNITS`` the units, and units can be
laid out side by side with ``make -j``. After routing, ``syn/layout/final_checks.tcl`` counts signal nets without a
wire and reports the worst setup, hold, recovery and removal slack of each corner from the extracted parasitics, and
``syn/layout/check_reports.py`` fails the unit on a router DRC violation, an unrouted net, a negative slack, a missing
report, section or figure, or a line it cannot read. The worst recovery and removal paths of each corner are kept
in ``7_reset_paths.rpt`` beside the other reports. The runs under the current constraints are in Unit layouts
below. The tables of this section are from earlier runs, under port delays that had no reset timing and a minimum
output delay of 20 ps.

Placement starts at 45% utilization and a density of 0.6. Hold is repaired with a margin of 20 ps. The RAM macros
get a halo of 2 um. Every unit uses the same settings but one. In the large build's ``mfb_clus`` the candidate FIFO's
register file macro sits far from its read flops, and with the usual margin hold at the slow corner was 8 ps short,
from the macro's read data to ``u_fifo.out_head[39]`` with 245 ps of clock skew between them. ``config.mk`` therefore
repairs hold with a margin of 60 ps in that unit alone.

Every unit in the two tables has every net routed, no router DRC violation, no negative setup or hold slack at either
corner, and a routed netlist that the equivalence checker proved equal to the RTL.

The rows marked with a dagger are units whose RTL changed since release 1.2, laid out again for release 1.3. The
saturation flag passes through ``mfb_fir``, ``mfb_sel``, ``mfb_peak`` and ``mfb_time``, and ``mfb_topk`` now launches
its sort from a flop of its own. We ran ``make pnr PNR_UNITS="mfb_fir mfb_sel mfb_peak mfb_time mfb_topk"`` and the
same with ``PNR_BUILD=large`` as separate runs of one unit each, two or three at a time with four threads each, on a
machine that other runs kept loaded at about 30 threads on eight cores. No unit needed a layout setting of its own. The
cells of these rows are counted after layout without fill and tap cells, so they include the buffers and tie cells
that the router's flow adds. That is why ``mfb_time`` has 4,809 cells here against 3,656 in its own synthesis, and
the small ``mfb_peak`` 27,404 against 21,828. From synthesis to the equivalence verdict
the large ``mfb_fir`` took 66 minutes, of which the equivalence checker took 18, and the other units 2 to 27 minutes
each.

``mfb_clus`` also changed since release 1.2 (the owner forest, the flag and kept copies of its high-fan-out
registers), and its rows carry a dagger too. Its release 1.3 runs, ``make pnr PNR_UNITS=mfb_clus`` in each build,
passed the layout checks, but the equivalence checker had not given its verdict when the run's time ran out. The
checker was then run again alone on the same routed netlists and synthesis stages, with the recipe's own command
(``equiv_command`` of the Makefile), and it found both equal to the RTL, in about 12 minutes each on the loaded
machine.

The rows marked with a hash are the units that the coincidence unit added or changed, and they were laid out for
release 1.2 by ``make pnr PNR_UNITS="mfb_coin mfb_out mfb_regs mfb_regs_ctrl mfb_regs_count"`` and the same with
``PNR_BUILD=large``, one unit at a time with four threads, and counted after layout without fill and tap cells. The
large build's ``mfb_coin`` is past 40,000 cells (44,432 in synthesis) and, like every unit, is laid out alone and at
full size. It took about eight minutes from synthesis to the equivalence verdict in each build, and the other four
units one to three minutes each. ``mfb_out``, ``mfb_regs_ctrl`` and ``mfb_regs_count`` read no build parameter, so
both builds synthesize them to the same netlist and their rows agree. The coincidence unit needed no layout setting of
its own, because its register file macros are among those that ``config.mk`` already lists.

Every other row keeps the result of an earlier run, on RTL that has not changed since in its unit. The ``mfb_ctx`` rows, marked with an asterisk, were laid out after the third round of
timing cuts and the context check word, and their cell column is the unit's synthesized count. The ``mfb_norm`` rows
of both builds, marked with a plus, were laid out after the fourth round of cuts and the relative times, by ``make
pnr PNR_UNITS=mfb_norm`` in each build, with the cell column the unit's synthesized count. Release 1.0's layouts of
``mfb_norm`` had 72,302 and 85,105 cells and 493.77 and 441.61 ps of setup slack at the slow corner. The rows without a mark are from
earlier runs, counted after layout without fill and tap cells.

================  =======  ==========  ==========  ========  ==========  ========
unit              cells    area (um2)  setup WC    hold WC   setup BC    hold BC
================  =======  ==========  ==========  ========  ==========  ========
mfb_ingest        2,885    970         718.15 ps   34.27 ps  769.27 ps   17.56 ps
mfb_ctx *         6,952    1,176       847.43 ps   36.63 ps  1283.40 ps  23.94 ps
mfb_dec           1,299    182         342.06 ps   37.77 ps  582.15 ps   25.80 ps
mfb_norm +        72,857   12,296      482.46 ps   46.50 ps  669.48 ps   17.01 ps
mfb_fir †         55,888   8,205       573.80 ps   53.14 ps  1244.91 ps  17.99 ps
mfb_sel †         1,841    240         1072.70 ps  29.68 ps  1381.80 ps  19.13 ps
mfb_peak †        27,404   3,978       463.40 ps   35.74 ps  1102.25 ps  16.94 ps
mfb_time †        4,809    661         1039.49 ps  29.02 ps  1370.93 ps  19.90 ps
mfb_clus †        187,460  30,234      507.63 ps   53.00 ps  1141.62 ps  15.83 ps
mfb_topk †        13,388   1,905       1257.54 ps  31.83 ps  1464.52 ps  26.86 ps
mfb_coin #        36,444   5,830       617.95 ps   40.89 ps  1267.61 ps  15.73 ps
mfb_out #         11,531   1,634       260.98 ps   45.03 ps  1044.78 ps  19.76 ps
mfb_regs #        3,850    541         274.26 ps   29.25 ps  774.37 ps   30.22 ps
mfb_regs_ctrl #   224      31          633.42 ps   57.45 ps  732.39 ps   23.67 ps
mfb_regs_count #  4,198    615         284.13 ps   49.82 ps  563.44 ps   32.55 ps
================  =======  ==========  ==========  ========  ==========  ========

================  =======  ==========  ==========  ========  ==========  ========
unit              cells    area (um2)  setup WC    hold WC   setup BC    hold BC
================  =======  ==========  ==========  ========  ==========  ========
mfb_ingest        2,887    960         720.23 ps   28.19 ps  770.26 ps   20.94 ps
mfb_ctx *         6,979    1,177       757.24 ps   41.44 ps  1231.88 ps  23.32 ps
mfb_dec           1,540    216         408.94 ps   37.58 ps  613.69 ps   30.81 ps
mfb_norm +        85,389   14,386      452.32 ps   41.57 ps  647.76 ps   14.60 ps
mfb_fir †         237,508  34,080      364.36 ps   43.44 ps  1065.14 ps  16.32 ps
mfb_sel †         3,973    522         1096.12 ps  28.05 ps  1400.66 ps  19.27 ps
mfb_peak †        57,227   8,425       487.20 ps   47.98 ps  1119.27 ps  17.55 ps
mfb_time †        4,780    657         986.32 ps   26.07 ps  1345.16 ps  19.73 ps
mfb_clus †        239,073  70,242      384.28 ps   98.56 ps  1078.18 ps  31.63 ps
mfb_topk †        16,454   2,796       1054.26 ps  33.57 ps  1399.67 ps  27.08 ps
mfb_coin #        58,864   21,003      645.93 ps   45.56 ps  1220.57 ps  13.43 ps
mfb_out #         11,531   1,634       260.98 ps   45.03 ps  1044.78 ps  19.76 ps
mfb_regs #        3,875    542         299.83 ps   29.82 ps  762.18 ps   28.00 ps
mfb_regs_ctrl #   224      31          633.42 ps   57.45 ps  732.39 ps   23.67 ps
mfb_regs_count #  4,198    615         284.13 ps   49.82 ps  563.44 ps   32.55 ps
================  =======  ==========  ==========  ========  ==========  ========

The area includes the RAM macros. A unit laid out alone meets its neighbours only through the port delays of
``syn/mfb.sdc``, so a path that crosses units is checked against that budget and not as a whole. The reset
synchronizer (four cells) was not laid out alone.

The fast corner's library has a third timing arc, a non-unate one, from pin A of the XOR2 and XNOR2 cells that the slow
corner's cells lack. The timer drops that arc with a warning (STA-1122) and times those cells at the fast corner by
their two unate arcs.

When a unit is synthesized alone, the timer of that step misses the clock on some paths that start at an input port,
because every input arrives a third of the period late by the SDC. The peak detector's path from ``sel_slot_level``
into its look-back misses by 83 ps (small) and 182 ps (large) there. In the whole block that input comes from a flop,
and the layouts meet the port budget.

Ring-buffer controller
----------------------

The voltage ring-buffer controller (``mfb_vrb``) is synthesized on its own, with the same libraries, constraints and
clock as the bank. ``make synth SYNTH_TOP=mfb_vrb`` runs the small build and
``make synth SYNTH_TOP=mfb_vrb SYNTH_BUILD=large`` the large one. Its units are kept as modules, and the run writes
its reports and ``tables.rst`` into ``build/synth/<build>/mfb_vrb``. The figures below are from one run of each
under the current port and reset constraints, on the RTL of commit a53c639, after the timing cuts described further
down.

The small build has 50,658 cells, 8,665 square microns and 13,326 flops, and the timer meets the clock with 156 ps to
spare (in ``mfb_vrb_trig``, from the reference unit's time of arrival ``u_ref.ref_toa[2]`` into its partial product
``u_ref.ref_partial_even[23]``). The synthesis summary's estimate meets it with only 17 ps, on the path from the W
order (``u_wr.w_order_rd[0]``) to ``m_axi_wdata``.

=============  ======  ==========  ======  ==========  ================  =============
unit           cells   area (um2)  flops   RAM macros  worst slack (ps)  cells on path
=============  ======  ==========  ======  ==========  ================  =============
mfb_rst_sync   4       1           2       0           2415              1
mfb_vrb_in     8,045   1,201       2,170   0           305               30
mfb_vrb_wr     7,308   1,976       1,559   4           478               25
mfb_vrb_trig   11,526  1,784       3,118   0           156               40
mfb_vrb_rd     17,040  2,711       5,079   0           458               9
mfb_vrb_dump   1,546   234         386     0           866               7
mfb_vrb_regs   5,129   754         1,012   0           237               15
whole block    50,658  8,665       13,326  4           156
=============  ======  ==========  ======  ==========  ================  =============

The large build has 82,450 cells, 14,784 square microns and 21,012 flops. The timer meets the clock with 79 ps to
spare (in ``mfb_vrb_wr``, from the retirement's borrow ``u_wr.retire_borrow_r2`` into the landed frame
``u_wr.g_beam[5].landed[56]``), and the summary's estimate with 6 ps, on the same W order path to ``m_axi_wdata`` as
in the small build.

=============  ======  ==========  ======  ==========  ================  =============
unit           cells   area (um2)  flops   RAM macros  worst slack (ps)  cells on path
=============  ======  ==========  ======  ==========  ================  =============
mfb_rst_sync   4       1           2       0           2415              1
mfb_vrb_in     23,393  3,624       6,698   0           422               27
mfb_vrb_wr     20,985  3,099       4,608   0           79                25
mfb_vrb_trig   15,833  3,803       4,314   4           186               38
mfb_vrb_rd     15,209  3,235       3,976   4           521               8
mfb_vrb_dump   1,553   235         386     0           1029              4
mfb_vrb_regs   5,413   784         1,028   0           443               16
whole block    82,450  14,784      21,012  8           79
=============  ======  ==========  ======  ==========  ================  =============

The estimate's margin is thin in both builds because an output must now settle within the port budget of a third of
the clock (868 ps). ``m_axi_wdata`` has no register in front of the port. The head of the W order picks between the
tag word and the packet FIFO's beat, and that select drives every data bit (82 loads in the small build's estimate,
65 in the large). Neither build keeps in the estimate the 100 ps that the second round of cuts aimed at, and the
large build falls short of it at the timer too.

The columns mean the same as in the bank's tables. The input unit grows threefold in the large build because it keeps
the frame state of eight beams instead of two, and its packet FIFO of 32 beats stays in flops.

Timing cuts
~~~~~~~~~~~

The first runs met the clock in the summary's estimate but not at the timer, which missed by 190 ps (small) and
249 ps (large). Most of the failing paths were 58 and 60-bit increments and decrements of a frame number, which
synthesis had built as ripple chains of some 60 gates (about 2.5 ns) that its estimate did not see. We cut every
failing path in the RTL.

* The input unit formed the header's frame plus one and minus one straight from the input port. It now tests whether
  a frame lies one above another from the bits of their difference, with no carry chain, and forms the frame less one
  and less two in halves, the low half as the header arrives.
* The writer set a beam's landed frame to the newest frame less two. The input unit now keeps that value beside the
  newest frame (``in_beam_closed``), so the writer only copies it.
* The writer's landed frame of a retiring packet was a subtraction from the retire RAM's read data. It is now split
  in halves, and the upper half is picked by the borrow in the next clock.
* In the large build the writer's slot sum from the packet FIFO's descriptor missed by up to 228 ps. The slot and the
  data address are now registered before the burst is issued. A packet's AW request leaves two clocks later. The W
  channel carries 17 beats for each packet, so the rate is unchanged, and ``vrb_rate`` and ``vrb_large`` still take
  one input beat a clock with no drop in both builds. The two clocks do come out of the packet FIFO's margin at full
  rate, which we have not measured.
* The reader's window walker keeps the upper half of the next frame ready, so a frame steps by one without a 60-bit
  carry.
* The reference unit multiplied 16 bits of the time of arrival by the low 16 bits of RATIO in one clock (-62 ps
  small, -158 ps large). Each piece is now multiplied as two bytes, and the running sum takes three partial products.
* The window sweep takes t from its bank a stage early and forms the upper half of the centre from t, t + 1 and t - 1
  made in the previous stage. A bank is written only while none of its items is in the pipeline, so this is safe.
* The register file decoded the counter clear and the delay table's index and data writes from ``commit_address``,
  after the write rules. They are now decoded from the write itself, which takes the late AXI4-Lite address off the
  rules' path. The function is the same.

After the cuts every unit test of the controller in both builds and every ``vrb_*`` top-level test passed again on
the simulator (``make test-unit_vrb_wr``, ``make test-vrb_dump`` and so on, 91 of 92 entries), and the small build's
Verilator entries of the same tests passed too (65 of 65, through the ``ci-model-*`` entries of ``make ci``). So did
the writer's two proofs and the controller's mutants m35, m38 and m40. ``vrb_system`` failed at the bank's own reset
check as before, a fault of its testbench start that has since been mended.

Second round of cuts
~~~~~~~~~~~~~~~~~~~~

After the first round the controller met the clock with little to spare: the summary's estimate by 48 ps (small) and
9 ps (large), and the timer by 104 ps and 119 ps. Every figure below is the worst path of the whole controller. We set
ourselves 100 ps at both the timer and the estimate in both builds, since slacks had moved by up to about 200 ps
between runs, and cut the paths in the RTL. The clock and the constraints are unchanged and no path is excepted.
Every figure of this section is from runs under the earlier port delays.

=====  ========  ======  =================================  ======  ================================  ================================
build  figure    before  worst path before                  after   worst path after                  make target
=====  ========  ======  =================================  ======  ================================  ================================
small  timer     104 ps  ``s_axil_awaddr[4]`` into          121 ps  ``u_trig.u_ref.ref_toa[2]`` into  ``make synth SYNTH_TOP=mfb_vrb``
                         ``u_regs.regs_pre[0]``                     ``ref_partial_even[23]``
small  estimate  48 ps   ``u_in.hdr_beam_s1`` into          226 ps  ``u_wr.w_order_rd[0]`` into       ``make synth SYNTH_TOP=mfb_vrb``
                         ``u_in.beam_prev[0][34]``                  ``m_axi_wdata[27]``
large  timer     119 ps  ``u_regs.tag_base[5]`` into        131 ps  ``u_trig.u_ref.ref_toa[2]`` into  ``make synth SYNTH_TOP=mfb_vrb``
                         ``u_wr.aw_addr_q[60]``                     ``ref_partial_even[23]``          ``SYNTH_BUILD=large``
large  estimate  9 ps    ``u_trig.u_sweep.tag_s5[3]`` into  206 ps  ``u_wr.retire_borrow_r2`` into    ``make synth SYNTH_TOP=mfb_vrb``
                         ``first_low_s6[31]``                       ``g_beam[6].landed[19]``          ``SYNTH_BUILD=large``
=====  ========  ======  =================================  ======  ================================  ================================

* The window sweep read both spans through the bank multiplexer in front of the 32-bit ends of stage 6, and the trial
  in front of the partial products of stage 3. Both are now taken into stage registers a clock early, like t. Each
  partial product also has its own copy of the trial, kept by attribute, because the timer found the shared
  register's fan-out on the signed product's path (86 ps in one large run).
* The writer's slot sum is split at the channel. The channel sum and the ring position are registered from the
  descriptor, and the position sum and the carry select follow in the next clock, so the data address still leaves
  in the third clock of the offer. The tag's address is formed the same way from the staged tag fields, so a tag
  now waits a clock longer for the AW register. Tags have no timing of their own at the ports, and a frame lands
  counted from the tag's response, so the landing bound of the specification is unchanged.
* ``m_axi_awready`` reached the write enables of the B order (64 entries in the small build) through the decision of
  which burst goes next, and one run gave that path -17 ps at the timer. The decision is now made without it, the
  free entries at the write pointers are written whenever a burst could go, and a tag waits for an empty AW register,
  so the handshake only loads the AW register and moves the pointers.
* The intake took its beam's state through the beam multiplexer in the check clock. The state is now captured with
  the header, and a header of the same beam in its check clock forwards the state it writes. The frame compares are
  made in halves side by side.
* The writer compared a retiring packet with the newest and previous frames of its beam through a beam
  multiplexer, and its landed frame with the landed frame after the borrow's 29-bit selection, whose fan-out the
  timer saw unbuffered (8 ps in one large run). Every beam now compares with its own frame state, and both upper
  halves that the borrow can pick are compared, in halves, before the borrow picks the result.
* The register file merged a write's strobed bytes with the old value read through the 32-way read multiplexer.
  Every register now merges with its own value, which takes that multiplexer off the path from the port.

Each cut keeps the behaviour at the ports as the interface specification gives it. Frame state, register writes and
windows appear at exactly the clocks they did before, and a landed frame at the same edge after the response that
completes it. Only a tag's AW request can leave a clock later than before, which the specification leaves free.

The cuts were made in four runs of each build, and the figures in between show how synthesis spends time that a
cut frees. It builds an operator as small and slow as its own estimate allows, and the timer, which sees
high-fanout nets unbuffered, can then find less slack than before. The first run (sweep banks, slot sum, tag address
and the intake's capture) gave the estimate 57 ps (small) and 125 ps (large) but the timer -17 ps (small, the
``m_axi_awready`` path) and 90 ps (large, the sweep's trial product). The second (the handshake, the compares in
halves and the register merge) gave 169 ps and 153 ps in the estimate and 122 ps and 8 ps at the timer (the
landed frame's borrow). The third (the borrow's late pick and the trial copies) gave 77 ps and 141 ps in the
estimate (small, the retiring packet's beam multiplexer into the counts) and 114 ps and 150 ps at the timer. The
fourth added the per-beam compares and gave the figures in the table. The smallest margin left was the reference
unit's 8 x 16 partial product (121 and 131 ps at the timer), which no cut touched.

Two more cuts were tried and dropped, each on a run of both builds. Registering RATIO, OFFSET, PRE and POST inside
the reference unit, which is safe because they change only while the block is idle, took the small build's timer to
89 ps on the same partial product, which synthesis built smaller once both of its inputs came from nearby flops.
Registering OFFSET alone, for the ``mfb_vrb_trig`` layouts' port path below, gave 167 ps (small) at the timer but
96 ps (large), on the writer's landed frame, a unit the change did not touch. So a later change elsewhere can still
move these margins by some tens of picoseconds.

On the final RTL of the second round the following ran and passed: lint (Verilator and slang), formatting and the
elaboration check of both controller builds; every ``vrb_*`` top-level test and the unit tests of the four changed
units in both builds (``make test-vrb_dump``, ``make test-unit_vrb_wr_large`` and so on), on the simulator and, for
the small build's entries, on Verilator, where ``vrb_system`` failed at the bank's own reset check as before, a fault
of its testbench start that has since been mended; the formal jobs ``mfb_vrb_wr_ring``, ``mfb_vrb_wr_tag``, ``mfb_vrb_trig_order``,
``mfb_vrb_trig_items``, ``mfb_vrb_trig_cover`` and ``mfb_vrb_regs_count``; and the mutants of the changed units
(m35, m36, m38, m40 and m42), each killed by its test; and ``make gls-vrb`` on the small build's new netlist (see
Gate level). No mutant's line was changed. The unit tests of the reader
and the dump unit, whose RTL did not change, and ``.ci/run`` were not run again.

Flops and RAM macros
~~~~~~~~~~~~~~~~~~~~

The controller's arrays use the same RAM wrappers as the bank. These are the arrays over 4,096 bits.

==========================  ================  =====  ===================  ===============================
array                       unit              build  size (bits)          kept as
==========================  ================  =====  ===================  ===============================
tag fields of ring entries  ``mfb_vrb_wr``    small  64 x 73 = 4,672      two 64x64 register file macros
retire fields               ``mfb_vrb_wr``    small  64 x 71 = 4,544      two 64x64 register file macros
delay table                 ``mfb_vrb_trig``  large  1,024 x 24 = 24,576  four 256x32 RAM macros
read buffer                 ``mfb_vrb_rd``    large  128 x 128 = 16,384   four 64x64 register file macros
==========================  ================  =====  ===================  ===============================

Every other array is at most 4,096 bits and stays in flops. The largest are the large build's packet FIFO
(``mfb_vrb_in``, 32 x 128, exactly 4,096 bits), the writer's tag and retire fields of 32 entries (2,528 and 2,272 bits)
and the small build's read buffer (2,048 bits).

Port to port
~~~~~~~~~~~~

No path may run from an input port to an output port of the controller either. In both builds the timer reports that
no path is found from ``all_inputs`` to ``all_outputs`` of the flat netlist (``port_to_port.txt``).

Layout
~~~~~~

The controller is past 40,000 cells in both builds, so ``make pnr`` lays it out unit by unit at full size, like the
bank, with the same ``syn/layout/config.mk``, the same ``syn/mfb.sdc`` and the same report checks and equivalence
check. No setting of the controller's own was needed. ``make pnr`` includes the controller's six units, and
``make pnr PNR_UNITS="mfb_vrb_in mfb_vrb_wr mfb_vrb_trig mfb_vrb_rd mfb_vrb_dump mfb_vrb_regs"`` lays out those
alone. The reset synchronizer is the bank's and was not laid out alone.

The tables of this section are from runs under the earlier port delays, without reset timing. The runs under the
current constraints are in Unit layouts below.

In the small build (``make pnr``, controller units) every unit has every net routed, no router DRC violation, no
negative setup or hold slack at either corner, and a routed netlist that the equivalence checker proved equal to its
RTL. The cells are counted after layout without fill and tap cells, and the area includes the RAM macros.

===============  =======  ==========  ==========  ========  ==========  ========
unit             cells    area (um2)  setup WC    hold WC   setup BC    hold BC
===============  =======  ==========  ==========  ========  ==========  ========
mfb_vrb_in *     9,522    1,324       693.56 ps   46.91 ps  1231.53 ps  22.53 ps
mfb_vrb_wr *     10,734   2,263       287.51 ps   36.92 ps  634.38 ps   20.60 ps
mfb_vrb_trig *   13,437   1,909       66.94 ps    40.37 ps  900.65 ps   20.74 ps
mfb_vrb_rd       21,655   3,097       304.26 ps   34.35 ps  734.62 ps   19.37 ps
mfb_vrb_dump     2,035    268         692.17 ps   59.97 ps  757.69 ps   22.76 ps
mfb_vrb_regs *   5,545    784         479.50 ps   49.63 ps  1118.80 ps  21.04 ps
===============  =======  ==========  ==========  ========  ==========  ========

The large build (``make pnr PNR_BUILD=large``, controller units) passes the same checks in every unit. The
``mfb_vrb_trig`` layouts have the thinnest setup margins of the twelve, 51 ps (large) and 67 ps (small) at the slow
corner, on the path from the input port ``regs_offset[32]`` into the upper half of t (``u_ref.ref_t``), which starts
a third of the period late by the port budget. In the whole controller that input comes from a register of
``mfb_vrb_regs``. The worst path between registers in the same layouts has 433 ps (large) and 400 ps (small). Before
the second round of cuts the large one had 40 ps, on its window sweep.

===============  =======  ==========  ==========  ========  ==========  ========
unit             cells    area (um2)  setup WC    hold WC   setup BC    hold BC
===============  =======  ==========  ==========  ========  ==========  ========
mfb_vrb_in *     28,121   4,016       534.88 ps   57.15 ps  1170.36 ps  20.95 ps
mfb_vrb_wr *     26,917   3,575       202.54 ps   38.44 ps  580.48 ps   21.17 ps
mfb_vrb_trig *   19,422   4,109       50.69 ps    61.24 ps  902.97 ps   22.30 ps
mfb_vrb_rd       23,873   3,989       241.43 ps   40.21 ps  739.64 ps   16.97 ps
mfb_vrb_dump     2,047    270         701.26 ps   54.45 ps  760.89 ps   19.84 ps
mfb_vrb_regs *   5,640    796         400.42 ps   47.94 ps  1079.94 ps  23.86 ps
===============  =======  ==========  ==========  ========  ==========  ========

The units marked * were laid out again in each build on the RTL after the second round of cuts, one at a time with two
threads, in two to ten minutes a unit from synthesis to the equivalence verdict on a busy machine. ``mfb_vrb_rd`` and
``mfb_vrb_dump``, whose RTL did not change, keep the results of the earlier runs, which were laid out two at a time
with four threads each. As with the bank, a path between two units is only checked against the port budgets of
``syn/mfb.sdc``, and the whole controller's synthesis above is the only run that times such paths as a whole.

FDMT front end
--------------

The front end is synthesized whole in both builds, with ``make synth SYNTH_TOP=mfb_fdmt`` and ``make synth
SYNTH_TOP=mfb_fdmt SYNTH_BUILD=large``, at the same corner, clock and constraints as the bank. Its six units and the
reset synchronizer stay modules, and the run writes its reports and ``tables.rst`` into
``build/synth/<build>/mfb_fdmt``. The slacks in the tables are the timer's. The layout estimate is reported for the
whole block only. The figures below are from one run of each under the current port and reset constraints, on the RTL
of commit f9c9a1b. Every output of the tree, the corner turn and the second stage leaves from a flop, and the tree's
current-spectrum buffer takes its address from the registered read (see below).

The small build has 146,582 cells, 32,886 square microns, 38,868 flops and 32 RAM macros. The synthesis summary's
estimate meets the clock with 14 ps, from the plan walk ``u_sum.u_plan.walk[0]`` into a beam's count of drops owed in
the second stage's scheduler (``u_sum.u_sched.g_beam[1].owed[55]``). The timer misses it by 3 ps on the same count,
from the event beam ``u_sum.u_sched.ev_beam_s2``, so the run fails. That is the only endpoint that misses, and the next
one (``owed[54]``) has 9 ps. The tree keeps 621 ps.

=============  =======  ==========  ======  ==========  ================  =============
unit           cells    area (um2)  flops   RAM macros  worst slack (ps)  cells on path
=============  =======  ==========  ======  ==========  ================  =============
mfb_rst_sync   4        1           2       0           2414              1
mfb_fdmt_in    10,080   1,515       2,714   0           295               44
mfb_fdmt_tree  70,402   10,522      19,662  0           621               22
mfb_fdmt_turn  32,981   4,853       8,977   0           72                25
mfb_fdmt_sum   27,252   15,132      6,315   32          -3                41
mfb_fdmt_out   791      119         212     0           1267              8
mfb_fdmt_regs  4,994    739         986     0           486               20
whole block    146,582  32,886      38,868  32          -3
=============  =======  ==========  ======  ==========  ================  =============

The large build has 342,442 cells, 721,519 square microns, 83,396 flops and 697 RAM macros. The summary's estimate
meets the clock with 4 ps, on the output unit's FIFO read from ``u_out.read_ptr`` to ``m_axis_tuser[1]``, which has
no register in front of the port. Its four latest paths between registers are the input unit's mask bank swap
(``u_in.in_swap_pending`` to ``u_in.in_mask_bank``, 92 ps) and three from the corner turn's row register
``u_turn.row_entry[65]`` into its entry table (96 to 99 ps). Every register endpoint meets the timer. The worst, with
4 ps, runs from the base address register ``u_regs.base[12]`` through the corner turn's address adder into
``u_turn.m_axi_awaddr[62]``. The tree keeps 114 ps, on the read walk's load from the lower plan queue
(``u_tree.g_level[1].u_merge.u_plan_lower.queue_head[0]`` to ``g_upper_row[11]``). The run still fails, on the
whole-block figure explained below.

=============  =======  ==========  ======  ==========  ================  =============
unit           cells    area (um2)  flops   RAM macros  worst slack (ps)  cells on path
=============  =======  ==========  ======  ==========  ================  =============
mfb_rst_sync   4        1           2       0           2412              1
mfb_fdmt_in    16,629   6,733       3,876   18          66                44
mfb_fdmt_tree  195,472  331,214     50,717  111         114               16
mfb_fdmt_turn  14,758   190,096     3,894   56          4                 41
mfb_fdmt_sum   109,586  192,594     23,681  512         162               33
mfb_fdmt_out   827      124         216     0           1421              4
mfb_fdmt_regs  5,114    754         1,010   0           353               9
whole block    342,442  721,519     83,396  697         -49971
=============  =======  ==========  ======  ==========  ================  =============

Each merge level writes one half of its current-spectrum buffer and reads the other. The row's take depends on the
hold test, which compares the incoming spectrum with the index held for the other half, so it arrives late in the
clock. The buffer's address is therefore steered by the registered read (``read_here``), and the take reaches only
the enables. This is safe because a half is written only while it is not full and read only while it is, so a read
and a write never meet in one half. The tree's merge checker asserts it.

The whole block's figure in the table (-49,971 ps) is ``s_axis_spec_tready``. The input unit drives that port with
its reset, so in the netlist the port is the synchronized reset net itself, with 13,780 loads in the large build. The
per-unit timer keeps no buffers on such a net and puts the port at 50,839 ps. The synthesized design's timer gives it
525 ps, and the estimate meets it. The small build has the same port on a reset net of 4,116 loads, whose slew
``design_rules.txt`` gives as 31,380 ps. Its table does not show the port, because each unit's path is taken at the
synthesized design's worst endpoint, which there is ``m_axis_tdata``.

On-chip RAM
~~~~~~~~~~~

The plan's column is the RAM of each unit as the table of the FDMT design notes (RAMs) gives it. Arrays over 4,096
bits go to macros through the RAM wrapper, and the macro column counts the whole macros, so it includes words and bits
that the arrays leave unused. Smaller wrapped arrays stay in flops (last column). Queues and tables that are not
behind the wrapper are not counted.

=============  ===========  ======================  ==========  ==========================
unit           plan (bits)  RAM macros              macro bits  RAM arrays in flops (bits)
=============  ===========  ======================  ==========  ==========================
mfb_fdmt_in    1,868        none                    0           1,536
mfb_fdmt_tree  18,656       none                    0           19,376
mfb_fdmt_turn  8,192        none                    0           7,168
mfb_fdmt_sum   82,192       32 ``fakeram7_128x64``  262,144     0
total          110,908                              262,144     28,080
=============  ===========  ======================  ==========  ==========================

=============  ===========  ===============================================  ==========  ==========================
unit           plan (bits)  RAM macros                                       macro bits  RAM arrays in flops (bits)
=============  ===========  ===============================================  ==========  ==========================
mfb_fdmt_in    76,388       18 ``fakeregfile_64x64``                         73,728      0
mfb_fdmt_tree  5,838,080    88 ``fakeram7_2048x39``, 23 ``fakeram7_256x32``  7,217,152   45,952
mfb_fdmt_turn  1,130,496    56 ``fakeram7_2048x39``                          4,472,832   0
mfb_fdmt_sum   2,361,472    512 ``fakeram7_256x32``                          4,194,304   0
total          9,406,436                                                     15,958,016  45,952
=============  ===========  ===============================================  ==========  ==========================

The large build places 697 macros holding 16.0 Mbit for the plan's 9.4 Mbit. Most of the difference comes from how
the wrapper tiles two arrays. A slot RAM of the turn unit holds 8,832 rows of 16 bits, and the wrapper rounds its depth to 16,384
words and tiles it from ``fakeram7_2048x39``, so only 16 of 39 bits of 8 rows of macros are used (4.5 Mbit of macros
for 1.1 Mbit). The delay rings of the tree use the same deep macro. A sub-band cache buffer of the second stage is 144
beats of 128 bits, and no macro of the build's list is both 144 words deep and wider than 64 bits, so each of the 128
buffers takes four ``fakeram7_256x32`` (512 macros, 4.2 Mbit for 2.4 Mbit). The FDMT dedispersion front end
architecture (Units and data flow) estimates on-chip RAM in bits only and gives no macro count. A wider macro of the
platform that is not in the build's list, such as ``fakeram7_256x256``, would hold a buffer in one macro (128 macros),
behind the same wrapper. It was not tried, because it needs a simulation model and the layout's macro settings.

Timing cuts
~~~~~~~~~~~

The first runs on this tree missed the clock at the timer in the second stage (small build, -155 ps, a beam's next
block into its ready flag) and in the corner turn (large build, -568 ps, one gate driving the address pins of all 56
slot macros). Synthesis builds every sum and compare as a ripple when its estimate allows it, and the timer, which
sees the wires and fan-out of the netlist as written, found 32- to 64-bit carry chains too slow wherever they started
at a register with many loads or behind a multiplexer. Each cut below keeps what the interface specification says
at the ports. Where a cut adds a clock, it delays when something may happen, never what comes out.

* Second stage's scheduler. A beam's written-through index and lost range are stored less the block's span, so the
  ready and lost flags compare the next block with a register instead of adding the span first. Compares and
  increments of block numbers are chained over 8-bit slices. The restart arithmetic splits its sums at bit 32 over
  its two existing stages, and forms the keep end as p / T - 1, p / T or p / T + 1 from the low bits. The turn
  unit's events reach the scheduler two clocks later, all with the same delay, and a mask swap one clock later.
* Second stage's fetch and walkers. The plan entries of a sub-band are registered before the row and offset
  products, and the row tests before the decision, so the fetch walker takes four clocks a sub-band instead of two.
  The ring guard reads the window start a clock early and sums the ring end in two halves, and the read address
  keeps the base's upper bits with and without the carry. The trial and plan walkers register the ratios before
  their products.
* Corner turn. Rows from the tree enter through a held register and a spare behind a registered ready, and each
  slot registers its own RAM request a clock ahead of the RAM (kept by attribute), so a beat leaves two clocks later.
* First stage. Each merge level takes its rows through a register slice of a held row and a spare.
* Register file. Writes whose rule reads no strobe, the plan and mask windows and ``ACTIVE`` are decoded from the
  accepted address and their own rule, not from the commit address, which waits on the enable rule's strobe check.

In the runs right after these cuts, before the scheduler's drop count, no unit had negative slack at the timer in
either build, and the layout estimate met the clock with 125 ps (small) and 4 ps (large) to spare. The margins move by up to 200 ps from run to run in units that did
not change. The large build's turn unit had 223, 33 and 94 ps in three runs in which only the second stage and the
register file changed, and the small build's estimate went from 85 ps to 1 ps and back to 125 ps, the low runs on
the input unit's mask bank, which no cut touched. So a later change elsewhere can take a margin below zero again, and
the large build falls short of the 100 ps that we aimed for (see the README's known issues).

FDMT front end layout
---------------------

The front end is past 40,000 cells (146,706 in the small build's synthesis), so ``make pnr`` lays it out unit by unit
at full size, like the bank and the controller, with the same ``syn/layout/config.mk``, the same ``syn/mfb.sdc`` and
the same report checks and equivalence check. Its six units are part of ``make pnr``, and
``make pnr PNR_UNITS="mfb_fdmt_in mfb_fdmt_tree mfb_fdmt_turn mfb_fdmt_sum mfb_fdmt_out mfb_fdmt_regs"`` lays out
those alone. The front end's RAM wrappers pick from the same five macros as the bank's, which ``config.mk`` already
takes from the Makefile's ``SYNTH_MACROS``, so no macro had to be added. The reset synchronizer is the bank's and was
not laid out alone.

The tables of this section are from runs under the earlier port delays, without reset timing. The runs under the
current constraints are in Unit layouts below.

The front end's timing cuts (the second stage's scheduler, fetch and walkers, a register slice in front of every
merge level, registered rows and slot RAM requests in the corner turn, and the register file's write decode) came
while the layouts ran. ``mfb_fdmt_in`` and ``mfb_fdmt_out`` did not change, and their rows are from runs before the
cuts. Every other row of the small build is from a run on the RTL with the cuts. The small runs took 2 to 22 minutes a unit from synthesis to the equivalence verdict, two at
a time with four threads each, on a machine loaded by other work.

In the small build every unit in the table has every net routed, no router DRC violation, no negative setup or hold
slack at either corner, and a routed netlist that the equivalence checker proved equal to its RTL. Cells are counted
after layout without fill and tap cells, and the area includes the RAM macros. Only ``mfb_fdmt_sum`` holds macros in
the small build (32 of them).

===============  =======  ==========  ==========  ========  ==========  ========
unit             cells    area (um2)  setup WC    hold WC   setup BC    hold BC
===============  =======  ==========  ==========  ========  ==========  ========
mfb_fdmt_in      8,548    1,267       614.50 ps   44.58 ps  757.22 ps   22.97 ps
mfb_fdmt_tree    74,296   10,894      921.84 ps   52.02 ps  1279.21 ps  17.70 ps
mfb_fdmt_turn    39,805   5,946       405.38 ps   54.88 ps  1065.15 ps  20.97 ps
mfb_fdmt_sum     41,194   17,044      163.66 ps   51.41 ps  537.01 ps   19.55 ps
mfb_fdmt_out     1,047    141         1226.25 ps  40.51 ps  1463.79 ps  31.30 ps
mfb_fdmt_regs    5,398    774         707.18 ps   38.53 ps  1216.01 ps  29.65 ps
===============  =======  ==========  ==========  ========  ==========  ========

The ``mfb_fdmt_sum`` row is from the second attempt. The first, on the RTL with the cuts, missed setup at the slow
corner by 13.18 ps on the path from the input ``regs_base[17]`` into the fetch's ``u_fetch.base_upper_plus[46]``. The
32 macros give the clock tree 172 to 444 ps of latency and 272 ps of skew, so hold repair put a chain of buffers on
that input, which left no room for the increment behind it. The fetch now registers the row store base before the
increment, and the base changes only while the block is idle, so the extra clock is not visible at the ports. In the
second attempt the unit meets every check above, and its clock tree still shows 287.67 ps of setup skew after
CTS. That run was on the scheduler before its drop count's subtractions were split over two clocks, the
last change of the unit, which was not laid out again.

In the large build ``mfb_fdmt_in``, ``mfb_fdmt_out`` and ``mfb_fdmt_regs`` pass the same checks. The macros column
counts RAM macros. ``mfb_fdmt_regs`` ran on the RTL with the cuts, and ``mfb_fdmt_sum`` (512 cache macros of 256x32
bits) was not laid out in the large build under these port delays.

===============  =======  ==========  ======  ==========  ========  ==========  ========
unit             cells    area (um2)  macros  setup WC    hold WC   setup BC    hold BC
===============  =======  ==========  ======  ==========  ========  ==========  ========
mfb_fdmt_in      21,194   6,757       16      500.33 ps   69.13 ps  714.14 ps   27.12 ps
mfb_fdmt_out     1,049    143         0       1264.01 ps  43.78 ps  1480.79 ps  30.90 ps
mfb_fdmt_regs    5,606    801         0       523.62 ps   40.41 ps  1135.24 ps  29.21 ps
===============  =======  ==========  ======  ==========  ========  ==========  ========

The large corner turn and the large stage-1 tree did not pass, on the RTL before the cuts. Their RAM macros (56 and
88 of the 2048x39 RAMs, 188,000 and 295,000 square microns) are over nine tenths of each unit's area, and the clock
tree that the router builds to them and to the flops between them has a latency of 430 to 880 ps with 290 to 375 ps
of skew, against about 80 to 240 ps in the other units. The minimum input delay of those runs (100 ps) assumed a
neighbour behind a tree like that of the other units, so every input bit needed a hold chain of up to about 700 ps,
and that chain took setup time from the input paths that share it. Each unit had two attempts with
``make pnr PNR_BUILD=large PNR_UNITS=...``, the first with the settings of every unit and the second with
``CORE_UTILIZATION=70`` in the environment, which packs the core to 70% instead of 45%.

=============  =======  ======================================================================================
unit           attempt  result
=============  =======  ======================================================================================
mfb_fdmt_turn  1 (45%)  13,440 cells in synthesis, 189,832 um2 with the macros. Routed, no DRC violation, hold
                        met at both corners (33.59 and 24.18 ps), setup met at BC (399.41 ps) and missed at WC
                        by 74.64 ps, from the input ``tree_spec_beam[2]`` through its hold chain into
                        ``beam_tile[4][53]``. Not checked for equivalence, since the report check failed.
mfb_fdmt_turn  2 (70%)  Latency 503 to 878 ps. Routed, no DRC violation, hold met, setup missed at WC by 321.36 ps
                        (input ``tree_spec_index[8]``), and by 96.94 ps between two registers.
mfb_fdmt_tree  1 (45%)  191,089 cells in synthesis. Stopped after the clock tree (latency 497 to 788 ps), where
                        hold repair reached its buffer limit (55,802 buffers) with hold still 636.78 ps short at
                        ``u_init.spec_beam[2]``, which an input drives.
mfb_fdmt_tree  2 (70%)  Latency 474 to 772 ps. After the clock tree, hold repair inserted 52,129 buffers and left
                        hold 596.19 ps short (``u_init.spec_index[4]``), and setup was 245 ps short at the input
                        ``tree_spec_index[10]``. Stopped there, when the cuts arrived.
=============  =======  ======================================================================================

The packed core made the turn worse, because the clock tree kept its depth (21 and 22 levels) in the smaller core.
The corner turn's cut registers the rows from the tree at its inputs, which moves the hold chains in front of that
register, where the whole input budget is free for them. Neither large unit was laid out again under these port
delays, and their layouts under the current constraints are in Unit layouts. Note also that the RAM wrapper maps the corner turn's 16-bit slot RAMs onto 39-bit macros, so more than
half of their bits are unused.

Unit layouts
------------

Every unit of the three blocks was laid out again under the constraints above, with ``make pnr PNR_UNITS=...`` and the
same with ``PNR_BUILD=large``, up to three units at a time with two threads each (``NUM_CORES=2`` and
``SYNTH_THREADS=2``). Each unit is synthesized alone, placed and routed at both corners with the settings of
``syn/layout/config.mk``, which did not change for these runs, checked from the reports and, if those checks pass,
proved equal to its RTL. The RTL column gives the commit that the run used. The two commits differ only in
``mfb_regs_ctrl``, ``mfb_topk``, ``mfb_time``, ``mfb_fdmt_in`` and a comment of the front end's scheduler, and those
units ran on 48a27e8. ``mfb_fdmt_tree``, ``mfb_fdmt_turn`` and ``mfb_fdmt_sum`` ran on the later commits c3f96be,
5e1121b and a6d0ebb, which drive every output of those units from a flop, register the second stage's read data and
change no other unit. The small ``mfb_fdmt_tree`` row is from a later run on f9c9a1b, which steers the tree's buffer
address by the registered read (see FDMT front end) and changes nothing else in the unit. The rows of ``mfb_clus`` and
``mfb_out`` come from later runs on 8adaa74, with their output ports registered and the clustering table's fold pick
taken in halves (see below). Slacks are in picoseconds, DRC counts the router's violations, and a unit whose report
check failed was not checked for equivalence.

==============  =====  =======  ========  =======  =========  =========  ========  =======  =========  =========  ======  ===  =======
unit            build  RTL      setup WC  hold WC  recov. WC  remov. WC  setup BC  hold BC  recov. BC  remov. BC  routed  DRC  equal
==============  =====  =======  ========  =======  =========  =========  ========  =======  =========  =========  ======  ===  =======
mfb_ingest      small  29a95cb  374.58    19.03    1669.26    30.44      621.70    20.11    1685.53    59.71      yes     0    yes
mfb_ingest      large  29a95cb  372.41    23.00    1525.67    60.69      622.91    17.21    1609.46    75.75      yes     0    yes
mfb_ctx         small  48a27e8  353.66    29.59    1622.50    37.06      606.39    14.98    1667.16    56.18      yes     0    yes
mfb_ctx         large  48a27e8  368.58    30.02    1679.10    51.01      613.69    14.68    1694.23    63.04      yes     0    yes
mfb_dec         small  29a95cb  360.96    53.50    1597.10    64.95      618.96    16.98    1645.33    80.34      yes     0    yes
mfb_dec         large  29a95cb  353.78    52.45    1583.84    64.60      609.86    17.52    1638.67    80.67      yes     0    yes
mfb_norm        small  29a95cb  235.60    46.66    1407.66    146.98     519.69    16.13    1574.23    97.07      yes     0    yes
mfb_norm        large  29a95cb  223.68    39.90    1195.66    140.76     531.56    16.39    1471.36    100.09     yes     0    yes
mfb_fir         small  29a95cb  507.29    48.88    1267.65    78.87      669.55    18.38    1508.22    63.49      yes     0    yes
mfb_fir         large  29a95cb  252.27    41.15    839.08     146.58     540.89    13.67    1309.93    83.15      yes     0    yes
mfb_sel         small  29a95cb  573.59    22.29    1589.98    47.72      725.70    17.03    1643.04    69.77      yes     0    yes
mfb_sel         large  29a95cb  574.04    23.90    1609.42    46.07      720.81    14.73    1655.12    66.75      yes     0    yes
mfb_peak        small  29a95cb  519.14    30.74    1485.61    32.06      687.98    18.18    1617.81    47.63      yes     0    yes
mfb_peak        large  29a95cb  323.40    37.95    1386.14    52.23      655.78    17.74    1564.99    51.15      yes     0    yes
mfb_time        small  48a27e8  584.53    42.60    1540.89    68.60      722.18    18.02    1625.21    68.60      yes     0    yes
mfb_time        large  48a27e8  584.11    38.43    1553.58    75.42      724.43    16.63    1632.82    78.74      yes     0    yes
mfb_clus        small  8adaa74  240.76    24.40    581.09     346.62     513.55    17.83    1158.63    187.18     yes     0    yes
mfb_clus        large  8adaa74  243.63    70.28    565.67     311.17     519.57    40.05    1075.84    176.26     yes     0    yes
mfb_topk        small  48a27e8  510.88    25.68    1683.55    40.84      680.36    15.06    1696.93    53.42      yes     0    yes
mfb_topk        large  48a27e8  384.74    23.50    1388.92    61.30      619.27    25.04    1555.19    72.25      yes     0    yes
mfb_coin        small  48a27e8  218.61    43.16    1497.29    49.04      536.16    13.24    1613.87    56.24      yes     0    yes
mfb_coin        large  48a27e8  198.72    45.72    1446.43    89.32      519.64    7.39     1594.59    62.08      yes     0    yes
mfb_out         small  8adaa74  242.82    29.42    1455.39    48.52      597.27    20.21    1586.89    62.38      yes     0    yes
mfb_out         large  8adaa74  242.82    29.42    1455.39    48.52      597.27    20.21    1586.89    62.38      yes     0    yes
mfb_regs        small  29a95cb  150.05    33.35    1428.73    39.54      514.07    16.22    1569.70    61.52      yes     0    yes
mfb_regs        large  29a95cb  90.48     32.94    1406.86    50.69      492.43    15.87    1559.64    69.16      yes     0    yes
mfb_regs_ctrl   small  48a27e8  448.80    62.55    1543.98    72.69      663.97    19.33    1625.26    84.39      yes     0    yes
mfb_regs_ctrl   large  48a27e8  448.80    62.55    1543.98    72.69      663.97    19.33    1625.26    84.39      yes     0    yes
mfb_regs_count  small  29a95cb  317.02    50.55    1543.81    83.74      612.24    39.58    1623.16    80.94      yes     0    yes
mfb_regs_count  large  29a95cb  317.02    50.55    1543.81    83.74      612.24    39.58    1623.16    80.94      yes     0    yes
mfb_vrb_in      small  29a95cb  411.09    30.92    1461.90    55.79      630.54    13.45    1597.66    60.08      yes     0    yes
mfb_vrb_in      large  29a95cb  309.93    53.75    1345.63    101.90     577.86    21.59    1538.69    77.12      yes     0    yes
mfb_vrb_wr      small  29a95cb  168.85    26.60    1352.09    57.33      516.48    21.73    1545.10    69.95      yes     0    yes
mfb_vrb_wr      large  29a95cb  166.77    35.64    1404.36    40.71      520.31    20.21    1563.67    49.11      yes     0    yes
mfb_vrb_trig    small  29a95cb  74.91     28.27    1608.26    32.48      573.90    23.09    1652.47    58.52      yes     0    yes
mfb_vrb_trig    large  29a95cb  34.04     57.36    1374.55    116.55     496.79    21.21    1550.77    87.49      yes     0    yes
mfb_vrb_rd      small  29a95cb  159.05    28.86    1416.68    40.68      510.18    20.30    1576.21    49.75      yes     0    yes
mfb_vrb_rd      large  29a95cb  111.47    27.29    1489.45    88.42      485.15    18.61    1606.79    80.05      yes     0    yes
mfb_vrb_dump    small  29a95cb  528.26    48.94    1619.77    48.87      702.20    17.56    1656.76    69.75      yes     0    yes
mfb_vrb_dump    large  29a95cb  557.79    57.13    1677.18    60.14      714.70    17.79    1686.19    74.69      yes     0    yes
mfb_vrb_regs    small  29a95cb  469.23    37.50    1525.74    34.87      677.20    16.49    1615.59    59.07      yes     0    yes
mfb_vrb_regs    large  29a95cb  485.21    38.93    1366.95    50.21      672.75    14.73    1547.46    62.61      yes     0    yes
mfb_fdmt_in     small  48a27e8  200.24    26.50    1528.46    39.68      536.53    24.44    1626.08    59.86      yes     0    yes
mfb_fdmt_in     large  48a27e8  67.96     51.18    1466.84    121.42     460.06    24.16    1606.63    86.49      yes     0    yes
mfb_fdmt_tree   small  f9c9a1b  503.04    53.40    1504.27    77.20      671.25    18.38    1616.49    69.81      yes     0    yes
mfb_fdmt_tree   large  c3f96be  -222.99   24.42    594.50     523.28     219.10    15.55    1193.63    231.13     yes     0    not run
mfb_fdmt_turn   small  5e1121b  440.14    44.09    1610.13    70.70      664.74    19.93    1673.39    56.53      yes     0    yes
mfb_fdmt_turn   large  5e1121b  13.70     65.87    633.43     358.70     466.29     10.67    1204.52    194.54     yes     0    yes
mfb_fdmt_sum    small  a6d0ebb  418.03    46.26    1345.79    151.00     661.82    11.40    1535.73    104.76     yes     0    yes
mfb_fdmt_sum    large  a6d0ebb  -263.79   42.76    246.01     570.61     176.17    17.09    1059.46    265.86     yes     0    not run
mfb_fdmt_out    small  29a95cb  444.58    53.63    1623.55    28.11      663.58    21.44    1660.63    61.35      yes     0    yes
mfb_fdmt_out    large  29a95cb  452.61    65.58    1617.37    39.06      665.28    18.28    1659.79    68.37      yes     0    yes
mfb_fdmt_regs   small  29a95cb  405.20    35.08    1521.84    35.66      670.42    14.81    1613.74    59.47      yes     0    yes
mfb_fdmt_regs   large  29a95cb  463.96    34.42    1451.06    33.53      683.98    13.75    1581.22    56.04      yes     0    yes
==============  =====  =======  ========  =======  =========  =========  ========  =======  =========  =========  ======  ===  =======

Two of the failing rows miss setup at the slow corner on an output port. Each of those outputs comes from a flop
behind a clock tree that the unit's RAM macros make deep (the last column gives the clock's latency at the flop). An
output must settle by 868 ps after the edge, because that is when the next unit's input is assumed to settle.

=================  =====  ===============================================================  =======  ==============
unit               build  path                                                             slack    clock at start
=================  =====  ===============================================================  =======  ==============
``mfb_fdmt_sum``   large  ``u_fetch.block_start[54]`` to ``sum_index[54]``                 -264 ps  613 ps
``mfb_fdmt_tree``  large  ``tree_idle`` to ``tree_idle``                                   -223 ps  751 ps
=================  =====  ===============================================================  =======  ==============

The clustering unit's idle flag missed setup on its port (-26.45 ps in the large build, from
``u_table.closing_q[63]`` through an AND over the table's closing flags and the FIFO state, behind 438 ps of clock
tree), and so did the bank's trigger data in the whole-block estimate (below). Both ports now leave a register that
is loaded with the value the port will have one clock later, formed from the unit's next state, so both behave
exactly as before. These are the ports that changed.

=====================  ============  =====================================================================
port                   unit          register loaded from
=====================  ============  =====================================================================
``clus_idle``          ``mfb_clus``  the sequencer's next state, the next valid flags of the table's
                                     pipeline, the drain stages and the output register, the table's next
                                     closing flags, the next flush request and the FIFO's next empty flag
``clus_fifo_free``     ``mfb_clus``  its own value less the write and plus the read of the clock
``m_axis_trig_tdata``  ``mfb_out``   the half of the entry that the next read pointer and beat select,
                                     with a push into that entry forwarded
=====================  ============  =====================================================================

The FIFO's free count was a sum of its three counters and a subtraction in front of the port, and its empty flag a
compare of the same sum. The free count is now a counter of its own, with the empty flag in a flop beside it. The
bound checkers assert on every clock that ``clus_idle`` equals its terms and that the trigger data show the head
entry's current half. Every other output of the two units leaves a flop or passes a few gates after one
(``coin_lst_ready``, ``out_idle``, the ring's ``wvalid`` and ``wlast`` and ``m_axis_trig_tvalid``), except the ring's
write data. ``m_axi_ring_wdata`` picks a half of the held record by the beat count, whose decode drives 128
multiplexers. Its line is named by a row of the mutant table, so it was left as it is. The unit's layouts keep 242.82
ps or more on every path (both builds give the same netlist), and the whole-block estimate keeps 12 ps on it (see
below). In the new layouts of ``mfb_clus`` the worst setup path at the slow corner runs from a flop of the output
record straight to its port (``clus_out_rec``), with 240.76 ps (small) and 243.63 ps (large) to spare.

The stage-1 tree and the corner turn drive every output from a flop that is loaded with the decode of the unit's next
state (``doc/fdmt_design.rst``, Interfaces between units), so each port shows the decoded value in the same clock. Both
units pass in the small build, and the turn passes in the large build too, where its thinnest margin is the input path
from ``regs_base[12]`` into the AW queue (``aw_addr[0][54]``, 13.70 ps at the slow corner). The large tree still misses
setup at the slow corner, by 222.99 ps (total negative slack 4,464.65 ps). Every output with a path misses, by 1 ps
(``tree_spec_index[54]``) to 223 ps (``tree_idle``), and only buffers sit between each of those flops and its port. The
clock reaches these flops about 750 ps after the edge (751 ps at ``tree_idle``, 759 ps at ``in_ch_ready``), later than
the macros (450 to 560 ps), because the tree to the unit's 50,000 flops is deep. A flop with an asynchronous reset then
needs 98 ps to its output, which leaves about 20 ps for the port buffer and the wire, so a register in the RTL cannot
close this. The port flops need an earlier clock than the rest of the unit.

The same run misses setup at 27 flop and macro pins, and the worst path into each of them starts at an input (such as
``in_ch_valid``, ``in_ch_first`` or ``regs_plan_entry``). They miss by up to 142 ps from ``in_ch_valid`` into
``u_init.c_value[6]``. Every path between two flops meets setup, the worst with 68 ps (``u_init.in_ch_ready`` into
``u_init.c_value[6]``). The capturing flop of the worst input path sees the clock 628 ps after the edge while the input
may change at 110 ps, so hold repair put chains of buffers on the path, 67 buffers and 2,237 ps at four points in
series. A register on the channel and plan inputs, like the corner turn's on its rows, would give those chains the whole
input budget, but it delays the channel handshake by a clock.

``mfb_fdmt_sum`` drives every output from a flop and registers each read data beat before it is written into the
cache (``doc/fdmt_design.rst``, Interfaces between units). The small build now meets every check, and its
latest output (``sum_trial[1]``) settles 467 ps early at the slow corner. In the large build ``m_axi_rdata`` ends at
flops in front of the 512 cache macros, and hold is met at both corners. That layout still misses setup on outputs.
Its clock tree, built for 24,362 sinks over a core of about 660 um square, reaches the flops 610 to 720 ps after the
edge, which leaves only about 150 ps for a flop's clock-to-output and its route to the pin. Eight output groups miss,
each driven straight from a flop: ``sum_index`` (15 of 64 bits, worst -264 ps), ``sum_trial`` (-65 ps),
``m_axi_araddr`` (6 of 60 bits, -47 ps), ``sum_first``, ``m_axi_arvalid``, ``sum_valid``, ``sum_beam`` and
``sum_last`` (-31 to -2 ps). Synthesis joins the flop of the worst bit with the fetch engine's copy of the block
start, so the placer keeps it beside the fetch logic, and 350 ps of repeaters carry it to the pin.
Copies kept for the ports alone would let those flops move to their pins, but the address bits already have flops
of their own and still miss. The rest needs the unit's floorplan (pins beside their flops, or a shorter clock
branch for the port flops). The run's report check failed, so its netlist was not checked for equivalence.

The recovery and removal figures come from the synchronized reset. A unit's ``rst_n`` fans out through a buffer tree
to every flop with an asynchronous clear or set, and hold repair adds delay at its root where the unit's clock tree
is deep, so removal is met with 28 ps or more in every unit. ``7_reset_paths.rpt`` of each run names the worst
recovery and removal path of each corner, for example from ``rst_n`` to the set pin of ``regs_idle`` (recovery,
1,544 ps) and to the clear pin of ``sets_open[0][3]`` (removal, 73 ps) at the slow corner in the small
``mfb_regs_ctrl``.

Six whole-block syntheses ran under these constraints. In each of them no path runs from an input to an
output and no path is timed from ``rst_n`` into the synchronizer. The timer column gives the worst path into a
register. The output column gives the worst output port at the timer of the synthesized design, whose clock is ideal,
against the 868 ps by which an output must settle.

=====================================================  ======================  ===========  ==========================================
run                                                    synthesis summary       timer        output
=====================================================  ======================  ===========  ==========================================
``make synth SYNTH_TOP=mfb_vrb``                       met, 17 ps              156 ps       267 ps (``m_axi_wdata``)
``make synth SYNTH_TOP=mfb_vrb SYNTH_BUILD=large``     met, 6 ps               79 ps        321 ps (``m_axi_wdata``)
``make synth SYNTH_TOP=mfb_fdmt``                      met, 14 ps              -3 ps        537 ps (``m_axis_tdata``)
``make synth SYNTH_TOP=mfb_fdmt SYNTH_BUILD=large``    met, 4 ps               4 ps         525 ps (``s_axis_spec_tready``)
``make synth``                                         met, 12 ps              70 ps        378 ps (``m_axi_ctx_wdata``)
``make synth SYNTH_BUILD=large``                       met, 50 ps              61 ps        402 ps (``m_axi_ctx_wdata``)
=====================================================  ======================  ===========  ==========================================

The bank's two runs are on 8adaa74, with the registered ports above and the fold pick in halves (see Timing cuts).
An earlier run of ``make synth``, on the tree before either, missed the clock by 1 ps in the summary on the path from
``u_out.trig_rd_ptr[0]`` to ``m_axis_trig_tdata[29]``, and the timer missed it by 17 ps on the fold's next pick. With
the trigger data registered the summary met the clock with 1 ps and the timer missed by 46 ps on the same pick, which
the cut in halves then closed.

In the small build the summary's latest path is now the ring's write data (``u_out.w_sent[1]`` to
``m_axi_ring_wdata[80]``, 12 ps), where the estimate puts a clock tree of 272 ps in front of the beat count. The
timer's worst path is in ``mfb_clus``, from the fold's rename ``u_table.table_fold_from[1]`` into the trace's
``u_trace.life_first[17]`` (70 ps). The small build has 389,368 cells, 62,878 square microns, 92,724 flops and 21 RAM
macros. The large build, run here for the first time under these constraints, has 612,583 cells, 144,074 square
microns, 134,550 flops and 109 RAM macros. Its summary's latest path is the same port (``u_out.w_sent[0]`` to
``m_axi_ring_wdata[78]``, 50 ps), and its timer's worst path is in ``mfb_topk``, from the merge's valid pipeline
``u_merge.merge_valid_pipe[3]`` into ``u_merge.merge_work[287]`` (61 ps). The top-K unit did not change, so that
margin is the run-to-run spread described in Timing cuts. The worst output ports at the timer are the context
writeback's data and last flag, read in ``mfb_ctx`` by its writeback read pointer (378 and 381 ps in the small build,
402 and 409 ps in the large one), which no unit layout has missed.

The per-unit tables of the bank above are from the earlier constraints. The front end's runs and their misses are
described in FDMT front end above.

Gate level
----------

``make gls`` runs the small build's synthesized netlist from ``make synth`` in the simulator, with the platform's cell
models and the macro models, timing checks off, and every register starting unknown. ``gls_reset`` first checks that
the control outputs are unknown before any reset (all 16 were), holds reset for eight clocks, and then requires every
control output (valid, ready and ``irq`` of each port) to be known on every one of the next 200 clocks. It passes.
``gls_traffic`` runs the top-level test ``test_single_series`` on the same netlist, with its scoreboard against the
reference model. ``gls_tau`` runs ``top_tau.test_scattered_pulses_short``, which injects six scattered pulses on the
tau grid at S/N 20 to 50 into one beam of two trials over eight block periods. Besides the scoreboard's comparison of
every list and trigger, it matches each pulse to its reported cluster and requires the cluster's time of arrival,
trials, template, level, tau state, tau level and refined tau to equal those of the model's cluster for the same
pulse, and at least one cluster to carry a scattered tau. On the RTL it takes under a minute and simulates 24 us,
against 18 us for ``test_single_series``.

All three ran on the netlist of ``make synth`` after the fifth round of timing cuts (384,396 cells, release 1.3),
which holds the coincidence unit. Its mode is off after reset, and no test turns it on. ``gls_reset`` passes. All 16
control outputs were unknown before reset and every one was known on each of the 200 clocks after it, in 14 minutes
of wall time. In four states neither ``gls_traffic`` nor ``gls_tau`` had a result after 65 minutes on a machine that
other runs kept loaded at about 35 threads on eight cores. ``gls_tau`` therefore runs on a compiled two-state model
of the same netlist and cell models (``gls_tau_COMPILED`` in the ``Makefile``), with every register starting from a
random value, and there it passes: all six pulses are reported with the model's tau fields, and the lists and
triggers equal the model's. ``gls_traffic`` stays in four states, and its run on this netlist was stopped unfinished
after 39 minutes, so it has not passed on it.

``gls_traffic`` took 40 and 30 minutes in two runs on release 1.2's netlist, 45 minutes on release 1.1's on a machine
busy with other runs, and 29 minutes in an earlier run of release 1.0 on a quieter one, so the gate-level tests have a
timeout of their own (``GLS_TIMEOUT``, 80 minutes). Each of them needs about 3.5 GB of memory.

No case with the coincidence mode on has run at gate level. The cases of ``top_coin`` simulate 55 to 224 us of the
bank's time, against 18 us for ``test_single_series``, so even the shortest would take about two hours on the
netlist.

The controller has targets of its own. ``make gls-vrb`` runs its small build's netlist from
``make synth SYNTH_TOP=mfb_vrb`` the same way. ``gls_vrb_reset`` runs the same reset check on the controller's 14
control outputs (valid, ready and ``irq`` of each port). All 14 were unknown before reset and every one was known on
each of the 200 clocks after it. ``gls_vrb_dump`` runs the top-level test ``vrb_dump.test_single_dump`` with its
scoreboard against the controller's reference model, and passes: one dump of 16 packets, 192 memory writes and 32
reads equal to the model's. It took 65 s. Both ran on the netlist of the ``make synth SYNTH_TOP=mfb_vrb``
run in the controller's table above. The large build's netlist was not run at gate level.

The front end's targets are ``make gls-fdmt``, on the small build's netlist from ``make synth SYNTH_TOP=mfb_fdmt``.
``gls_fdmt_reset`` runs the same reset check on the front end's 13 control outputs (valid, ready and ``irq`` of each
port). ``gls_fdmt_traffic`` runs the top-level case ``fdmt_traffic.test_single_pulse``, which was written for it and
also runs on the RTL: one dispersed pulse at trial 8 in 280 spectra of one beam at the widest band, one block set of 16
trials compared sample for sample with the model, and every counter, the status and the interrupt compared at the
end. The case lasts 48,644 clocks, because a block of 256 samples needs 271 spectra and each spectrum takes 143
clocks at the specification's input interval. In four states the front end's netlist ran at about a fifth of a CPU
second a clock, which would be some three hours of CPU for this case, so ``gls_fdmt_traffic`` runs on a compiled
two-state model of the same netlist and cell models, with every register starting from a random value. Unknown values
are not modelled there, which is why the reset check stays in four states.

Both tests pass on the netlist of an earlier small run on commit 20bcb2c (146,706 cells), whose front-end RTL differs
from that of the table above only in the tree's buffer address. The netlist in that table was not run at gate level. All
13 control outputs were unknown before reset and every one was known on each of the 200 clocks after it, in 23 s of
wall time. The traffic case finds all 16 blocks equal to the model and the counters, status and interrupt as the model
gives them, with the pulse peaking at trial 9 as on the RTL. Building the model took 16 s and the case 145 s. The large build's
netlist was not run at gate level.
