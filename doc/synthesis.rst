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

Every data port has its own maximum and minimum delay. The neighbours of the block are registered, so an input
arrives at most a third of the period after the edge and an output must leave a third of the period for the
neighbour. The minimum input delay is 100 ps. A neighbour's flop sits behind a clock tree like ours (about 80 ps of
insertion delay in the unit layouts) and adds a fast clock-to-output delay, so an input cannot change earlier. The
minimum output delay is 20 ps.

The only exception is a false path from ``rst_n``. The reset enters through the two-flop synchronizer
(``mfb_rst_sync``), whose first flop takes it asynchronously, and a unit laid out alone sees the synchronized reset
at a port whose tree is only built in layout.

====================  =========  =========  =====================================================
port group            max delay  min delay  note
====================  =========  =========  =====================================================
every input but clk   868 ps     100 ps     ``rst_n`` is also a false path start
every output          868 ps     20 ps
====================  =========  =========  =====================================================

Results
-------

The small build (``make synth``) has 543,929 cells, 79,594 square microns and 103,781 flops. The synthesis summary
meets the clock with 79 ps to spare, and the timer's worst path misses it by 139 ps, in ``mfb_norm``.

============  =======  ==========  =======  ==========  ================  =============
unit          cells    area (um2)  flops    RAM macros  worst slack (ps)  cells on path
============  =======  ==========  =======  ==========  ================  =============
mfb_rst_sync  4        1           2        0           2412              1
mfb_ingest    2,643    847         675      2           908               22
mfb_ctx       5,308    744         1,352    0           914               6
mfb_dec       959      156         267      0           446               24
mfb_norm      70,508   11,043      22,188   0           -139              45
mfb_fir       39,333   6,033       7,326    0           117               39
mfb_sel       1,077    177         415      0           1389              14
mfb_peak      8,899    1,404       2,518    0           415               29
mfb_time      2,786    432         799      0           31                39
mfb_clus      376,503  53,347      58,696   7           236               39
mfb_topk      20,496   3,064       5,727    0           182               49
mfb_out       9,083    1,383       2,544    0           490               44
mfb_regs      6,205    950         1,272    0           112               36
whole block   543,929  79,594      103,781  9           -139
============  =======  ==========  =======  ==========  ================  =============

The large build (``make synth SYNTH_BUILD=large``) finished as a whole, in about ten minutes on four threads. It has
787,924 cells, 120,224 square microns and 155,886 flops. The summary meets the clock with 23 ps to spare, and the
timer's worst path misses it by 228 ps, again in ``mfb_norm``.

============  =======  ==========  =======  ==========  ================  =============
unit          cells    area (um2)  flops    RAM macros  worst slack (ps)  cells on path
============  =======  ==========  =======  ==========  ================  =============
mfb_rst_sync  4        1           2        0           2412              1
mfb_ingest    2,619    845         677      2           748               9
mfb_ctx       5,272    744         1,349    0           1047              5
mfb_dec       1,191    186         317      0           356               26
mfb_norm      84,147   13,049      25,976   0           -228              45
mfb_fir       157,309  24,030      26,875   0           7                 42
mfb_sel       2,416    391         984      0           1387              14
mfb_peak      20,587   3,269       5,446    0           141               27
mfb_time      2,785    438         815      0           -20               34
mfb_clus      383,910  57,672      59,129   17          32                36
mfb_topk      112,069  17,215      30,448   6           367               45
mfb_out       9,266    1,420       2,596    0           496               44
mfb_regs      6,224    950         1,272    0           -48               36
whole block   787,924  120,224     155,886  25          -228
============  =======  ==========  =======  ==========  ================  =============

Cell counts hold every cell of the unit, flops and macros included. The area is the cell area before layout. The
last column counts the logic cells on the unit's worst path, without its launch flop.

Paths that miss the clock
-------------------------

These paths have negative slack at the timer and have to be pipelined in the RTL. None of them is fixed yet.

==============  =====  ===================================  ==================================  =======  =====
unit            build  startpoint                           endpoint                            slack    cells
==============  =====  ===================================  ==================================  =======  =====
``mfb_norm``    small  ``scale_diff_s2[3]``                 ``scale_part_mid_s3[41]``           -139 ps  45
``mfb_norm``    large  ``scale_recip_s2[1]``                ``scale_part_low_s3[40]``           -228 ps  45
``mfb_regs``    large  ``aw_addr[5]``                       ``tail_step_q[21]``                 -48 ps   36
``mfb_time``    large  ``bank_pipe[1]``                     ``toa_low_s3[33]``                  -20 ps   34
==============  =====  ===================================  ==================================  =======  =====

The normalizer's path is the 33-bit by 10-bit product of the level scaling. Splitting the reciprocal into shorter
parts, or keeping the partial products in carry-save form for one more stage, takes it under the clock. The time
unit selects the series descriptor by its bank and adds a half of the time of arrival in the same clock. The register
file computes the ring tail step in the same clock as the write decode and the strobe merge.

The worst paths move between runs, because any change of the text draws the cells anew. An earlier run of the large
build, before the carry store moved to the 256x32 macros, had the normalizer at -191 ps, a path of ``mfb_clus`` from
the table's entry state through its ready into the candidate FIFO's count at -108 ps, ``mfb_time`` at -41 ps and
``mfb_regs`` at -16 ps. The paths of ``mfb_fir`` (7 ps in the large build) and ``mfb_time`` in the small build (31 ps)
pass with little margin.

Flops and RAM macros
--------------------

An array that is read one word a clock and holds more than 4,096 bits sits behind a RAM wrapper (``mfb_ram_sp``,
``mfb_ram_1r1w``), which tiles it from the platform's macros. A smaller one stays in flops inside the wrapper. The
macros have simulation models of their own in ``rtl/macros``, which the testbenches and the gate-level runs use and
synthesis replaces with the library cells.

=======================  ===============  =================  ===========================  =========================
array                    unit             words x bits       small build                  large build
=======================  ===============  =================  ===========================  =========================
sample FIFO              ``mfb_ingest``   64 x 67            2 x ``fakeregfile_64x64``    2 x ``fakeregfile_64x64``
candidate FIFO           ``mfb_clus``     64 x 192           3 x ``fakeregfile_64x64``    3 x ``fakeregfile_64x64``
carry store              ``mfb_clus``     beams x 64 x 221   4 x ``fakeram7_128x64``      14 x ``fakeram7_256x32``
record store             ``mfb_topk``     2K x 256           flops (2,048 bits)           6 x ``fakeregfile_32x46``
=======================  ===============  =================  ===========================  =========================

The carry store is single-ported because a beam's carried clusters are written as the block set closes and read
back as the next one opens, never both at once. The wrapper takes the 128x64 macro up to 128 words, 256x32 up to
1,024 words and 2048x39 beyond. The large carry store is two rows of seven 256x32 macros, with the row of a read
registered to steer the read data.

Every other array over 4,096 bits is read in parallel every clock and stays in flops. The figures are the flop bits
that synthesis kept, from its register record.

=============================================  ==========  ==========  =============================================
flop array                                     small bits  large bits  why flops
=============================================  ==========  ==========  =============================================
clustering table entries                       28,544      28,544      every entry is matched against each candidate
clustering merge tree nodes                    27,528      27,528      pipeline registers of the merge reduction
normalizer sort network levels                 11,482      12,442      pipeline registers of the 32-input network
top-K sort network levels                      1,296       17,600      pipeline registers of the bitonic sort
top-K merge network levels                     864         7,040       pipeline registers of the bitonic merge
filter adder tree sums                         1,318       6,428       pipeline registers of the adder trees
filter products                                1,358       6,302       pipeline registers after the multipliers
filter coefficient banks                       1,536       6,144       every tap of both banks is read every clock
filter delay lines                             1,920       5,952       every tap is read every clock
=============================================  ==========  ==========  =============================================

Units out of proportion
-----------------------

Three units hold far more logic than their throughput asks for.

* ``mfb_clus`` is 376,503 cells (69% of the small build) and 383,910 cells in the large one. Its table holds 28,544
  flop bits and its merge tree 27,528. The merge tree is being replaced by a serial fold.
* ``mfb_norm`` is 70,508 cells and 22,188 flops in the small build (84,147 and 25,976 in the large one). Its 32-input
  sort network is pipelined at every level, yet it sorts only twice per level and series block, twelve times in
  some 2,000 clocks in the large build. A network that reuses one level of compare-exchange cells over several clocks would do.
* ``mfb_topk`` is 112,069 cells and 30,448 flops in the large build, for one merge of 16 new clusters into the 16
  kept ones per beam and block set. Its bitonic sort and merge are pipelined at every level, while a list arrives at
  most once per block set and beam. Folding the networks the same way would save most of it.

Port to port
------------

No path may run from an input port to an output port. The synthesis run times every path from ``all_inputs`` to
``all_outputs`` of the flat netlist (``port_to_port.txt`` in the run folder). Both builds show exactly one such path,
from ``s_axis_tuser[0]`` through three cells of ``mfb_ingest`` to ``s_axis_tready``, with 706 ps of slack. Once ``s_axis_tready`` is driven from a flop, the same report must list no path. That run has
not been made yet.

Layout
------

The block is far past the 40,000 cells that a layout run takes whole, so ``make pnr`` lays it out unit by unit. Each
unit is synthesized alone with the block's constraints, placed and routed under OpenROAD-flow-scripts with
``syn/layout/config.mk`` at the slow (WC) and fast (BC) corners of ASAP7, and proved equal to its RTL by the
equivalence checker. ``PNR_BUILD`` picks the build and ``PNR_UNITS`` the units. After routing,
``syn/layout/final_checks.tcl`` counts signal nets without a wire and reports the worst setup and hold slack of each
corner from the extracted parasitics, and ``syn/layout/check_reports.py`` fails the unit on a router DRC violation,
an unrouted net, a negative slack, a missing report or section, or a line it cannot read.

Placement starts at 45% utilization and a density of 0.6. Hold is repaired with a margin of 20 ps. The RAM macros
get a halo of 2 um.

The table gives the small build. Cells are counted after layout without fill and tap cells, and include the clock
tree and the hold buffers. Every unit listed has every net routed, no router DRC violation, and a routed netlist that
the equivalence checker proved equal to the RTL.

============  ======  ===========  ==========  ==========  ==========  ==========
unit          cells   area (um2)   setup WC    hold WC     setup BC    hold BC
============  ======  ===========  ==========  ==========  ==========  ==========
mfb_ingest    3,367   927          675.69 ps   47.43 ps    749.37 ps   17.60 ps
mfb_ctx       7,204   918          863.70 ps   30.76 ps    1291.52 ps  24.03 ps
mfb_dec       1,299   182          342.06 ps   37.77 ps    582.15 ps   25.80 ps
mfb_fir       44,036  6,482        412.61 ps   45.11 ps    1260.58 ps  17.76 ps
mfb_sel       1,835   239          1107.66 ps  32.67 ps    1398.59 ps  19.34 ps
mfb_peak      11,453  1,672        531.06 ps   38.19 ps    1148.57 ps  19.08 ps
mfb_time      3,769   523          566.49 ps   30.15 ps    1252.32 ps  19.10 ps
mfb_topk      24,660  3,578        298.12 ps   39.66 ps    1334.06 ps  19.51 ps
mfb_out       11,078  1,587        284.14 ps   32.87 ps    1054.14 ps  19.88 ps
mfb_regs      7,346   1,049        245.95 ps   47.27 ps    1024.34 ps  32.17 ps
============  ======  ===========  ==========  ==========  ==========  ==========

The area includes the two register file macros of ``mfb_ingest``. A unit laid out alone meets its neighbours only
through the port delays of ``syn/mfb.sdc``, so a path that crosses units is checked against that budget and not as a
whole. Two units were not laid out. ``mfb_norm`` (70,508 cells) misses the clock already in synthesis, and
``mfb_clus`` (376,503 cells) is being rebuilt around a serial fold. The reset synchronizer (four cells) was not laid
out alone.

The large build's units that stay under 40,000 cells were laid out the same way (``make pnr PNR_BUILD=large``), with
the same outcome for each: every net routed, no router DRC violation, no negative slack at either corner, and a routed
netlist equal to the RTL. ``mfb_fir`` (157,309 cells), ``mfb_topk`` (112,069), ``mfb_norm`` and ``mfb_clus`` were not
laid out in the large build.

============  ======  ===========  ==========  ==========  ==========  ==========
unit          cells   area (um2)   setup WC    hold WC     setup BC    hold BC
============  ======  ===========  ==========  ==========  ==========  ==========
mfb_ingest    3,414   923          673.67 ps   39.16 ps    748.38 ps   20.21 ps
mfb_ctx       7,296   923          820.62 ps   41.60 ps    1271.14 ps  25.00 ps
mfb_dec       1,540   216          408.94 ps   37.58 ps    613.69 ps   30.81 ps
mfb_sel       3,927   518          1071.52 ps  26.38 ps    1392.22 ps  19.18 ps
mfb_peak      25,460  3,734        488.52 ps   44.11 ps    1130.74 ps  19.78 ps
mfb_time      3,761   522          578.21 ps   31.45 ps    1308.12 ps  20.04 ps
mfb_out       11,078  1,587        284.14 ps   32.87 ps    1054.14 ps  19.88 ps
mfb_regs      7,303   1,049        258.44 ps   43.34 ps    1023.36 ps  29.45 ps
============  ======  ===========  ==========  ==========  ==========  ==========

Gate level
----------

``make gls`` runs the small build's synthesized netlist from ``make synth`` in the simulator, with the platform's
cell models and the macro models, timing checks off, and every register starting unknown. ``gls_reset`` first checks
that the control outputs are unknown before any reset (all 16 were), holds reset for eight clocks, and then requires
every control output (valid, ready and ``irq`` of each port) to be known on every one of the next 200 clocks. It
passes. ``gls_traffic`` runs the top-level test ``test_single_series`` on the same netlist. It has not passed yet. The
210 clocks of ``gls_reset`` took 145 s with the start-up, and a run of ``gls_traffic`` under a limit of 4,800 s had
not ended after 45 minutes.
