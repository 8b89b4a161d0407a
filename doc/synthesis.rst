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

The small build (``make synth``) has 421,682 cells, 68,368 square microns and 90,640 flops. The synthesis summary
meets the clock with 62 ps to spare. The timer's worst path misses it by 121 ps in ``mfb_fir``.

============  =======  ==========  ======  ==========  ================  =============
unit          cells    area (um2)  flops   RAM macros  worst slack (ps)  cells on path
============  =======  ==========  ======  ==========  ================  =============
mfb_rst_sync  4        1           2       0           2413              1
mfb_ingest    2,901    888         756     2           704               26
mfb_ctx       5,265    742         1,352   0           1023              5
mfb_dec       954      156         267     0           531               25
mfb_norm      71,599   11,176      22,568  0           35                37
mfb_fir       39,436   6,045       7,326   0           -121              39
mfb_sel       1,079    177         415     0           1400              15
mfb_peak      20,435   3,241       6,158   0           22                35
mfb_time      2,829    445         837     0           3                 34
mfb_clus      241,167  40,038      41,416  17          192               49
mfb_topk      20,555   3,114       5,727   0           26                51
mfb_out       9,124    1,386       2,544   0           439               44
mfb_regs      2,858    444         600     0           530               29
whole block   421,682  68,368      90,640  19          -121
============  =======  ==========  ======  ==========  ================  =============

The large build (``make synth SYNTH_BUILD=large``) is synthesized as a whole on four threads, in ten to thirty minutes
depending on the load of the machine. It has 730,009 cells, 160,399 square microns and 152,763 flops. The summary
meets the clock with 51 ps to spare, and the timer's worst path misses it by 118 ps, in ``mfb_clus``.

============  =======  ==========  =======  ==========  ================  =============
unit          cells    area (um2)  flops    RAM macros  worst slack (ps)  cells on path
============  =======  ==========  =======  ==========  ================  =============
mfb_rst_sync  4        1           2        0           2412              1
mfb_ingest    2,896    887         758      2           714               12
mfb_ctx       5,284    744         1,349    0           967               6
mfb_dec       1,186    185         317      0           360               27
mfb_norm      84,802   13,163      26,356   0           -96               43
mfb_fir       157,810  24,033      26,875   0           3                 41
mfb_sel       2,416    391         984      0           1384              14
mfb_peak      43,983   6,968       12,741   0           -27               33
mfb_time      2,864    453         853      0           -22               36
mfb_clus      301,942  94,127      48,212   45          -118              12
mfb_topk      111,260  17,059      30,448   6           373               39
mfb_out       9,249    1,425       2,596    0           476               44
mfb_regs      2,856    446         600      0           450               44
whole block   730,009  160,399     152,763  53          -118
============  =======  ==========  =======  ==========  ================  =============

Cell counts hold every cell of the unit, flops and macros included. The area is the cell area before layout and
includes the RAM macros. The last column counts the logic cells on the unit's worst path, without its launch flop.
``mfb_regs`` is the AXI4-Lite slave and register file alone, and its control and counters (``mfb_regs_ctrl``,
``mfb_regs_count``) are counted in the whole block.

Paths that miss the clock
-------------------------

Two rounds of cuts were made in the RTL after the first runs. The first took the normalizer's scaling product,
the time unit's upper index half and the register file's tail step into stages of their own. The second split the
normalizer's slice sum over two stages, formed the tau refinement's denominator over two stages and registered the
clustering fold's pick. A third took the pending target out of the plain links of the clustering's first fold pick
and gave the pending update's link flag a flop of its own, which brought that path from -84 ps to 278 ps in the small
build and from -34 ps to 265 ps in the large one. These paths still have negative slack at the timer in the runs
above.

==============  =====  =============================================  ========================================  =======
unit            build  startpoint                                     endpoint                                  slack
==============  =====  =============================================  ========================================  =======
``mfb_fir``     small  ``fir_side_pipe[32]``                          ``g_filter[2].product_s3[84]``            -121 ps
``mfb_clus``    large  ``set_beam[1]``                                ``u_carry`` macro ``addr_in[5]``          -118 ps
``mfb_norm``    large  ``u_stats.stats_out_bank``                     ``u_update.update_base_step_u1[31]``      -96 ps
``mfb_peak``    large  ``g_vertex[0].u_vertex.square_s8[3]``          ``g_vertex[0].u_vertex.bend_s9[30]``      -27 ps
``mfb_time``    large  ``shift_high_s3[0]``                           ``time_ev_data[180]``                     -22 ps
==============  =====  =============================================  ========================================  =======

The filter's path is the 12 by 17 bit multiply and its carry chain. Copying the bank select per multiplier and
picking the coefficient a clock early were tried and left it near -75 ps in a run of the unit alone, so the multiply
itself has to be split over two stages, which adds a clock to the filter's latency. The clustering path is the
carry store's address, from the beam register through the address multiplexer to the 18 RAM macros of the store. It
has 12 cells, but two of its nets drive about 100 fF each and take some 700 ps at the timer, which buffers no such
net. The time unit's path is the 34-bit add of the time of arrival's upper half, the normalizer's is the smoothed
baseline step after the statistics, and the peak detector's is the bend term of the vertex value. The worst paths move
between runs, because any change of the text draws the cells anew, and slacks of the same path differ by up to about
100 ps from run to run (the time unit's path had -96 ps in an earlier run of the large build and -22 ps in this one,
and the filter's large-build path, -14 ps before, meets the clock by 3 ps here).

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
trace regions            ``mfb_clus``     one a trial and beam                    one word a clock, in trial order
record store             ``mfb_topk``     2,048 (large)                           one record a clock
=======================  ===============  ======================================  ==================================

The small build holds 19 macros (five 128x64 and nine 256x32 RAMs, five 64x64 register files) and the large build
53 (twelve 2048x39 and thirty 256x32 RAMs, five 64x64 and six 32x46 register files). The small build's record store
is 2,048 bits and stays in flops. The carry store, the member log and the trace regions are single-ported because
each is either written or read at any one time.

Every other array over 4,096 bits is read in parallel every clock and stays in flops. The figures are the flop bits
that synthesis kept, from its register record of the large build.

=============================================  ==========  =============================================
flop array                                     large bits  why flops
=============================================  ==========  =============================================
clustering table entries                       35,200      every entry is matched against each candidate
top-K sort network levels                      17,600      pipeline registers of the bitonic sort
normalizer sort network levels                 12,442      pipeline registers of the 32-input network
top-K merge network levels                     7,040       pipeline registers of the bitonic merge
filter adder tree sums                         6,428       pipeline registers of the adder trees
filter products                                6,302       pipeline registers after the multipliers
filter coefficient banks                       6,144       every tap of both banks is read every clock
member log owner tags                          6,144       every tag is renamed in parallel by a fold
filter delay lines                             5,952       every tap is read every clock
=============================================  ==========  =============================================

Units out of proportion
-----------------------

Three units hold far more logic than their throughput asks for.

* ``mfb_clus`` is 241,167 cells in the small build and 301,942 in the large one (57% and 41% of the block). The
  serial fold replaced the merge tree, whose nodes held 27,528 flop bits, so the unit shrank from 376,503 cells in the
  small build. Most of what is left is the table's parallel match, 768 time comparisons of 32 bits, and the member
  log's owner tags with their comparators.
* ``mfb_norm`` is 71,560 cells and 22,568 flops in the small build (84,693 and 26,356 in the large one). Its 32-input
  sort network is pipelined at every level, yet it sorts only twice per level and series block, twelve times in
  some 2,000 clocks in the large build. A network that reuses one level of compare-exchange cells over several clocks
  would do.
* ``mfb_topk`` is 111,197 cells and 30,448 flops in the large build, for one merge of 16 new clusters into the 16
  kept ones per beam and block set. Its bitonic sort and merge are pipelined at every level, while a list arrives at
  most once per block set and beam. Folding the networks the same way would save most of it.

Port to port
------------

No path may run from an input port to an output port. The synthesis run times every path from ``all_inputs`` to
``all_outputs`` of the flat netlist (``port_to_port.txt`` in the run folder). In both builds the report says that no
path is found, now that ``s_axis_tready`` comes from a flop.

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

The table gives the small build. Every unit listed has every net routed, no router DRC violation, and a routed
netlist that the equivalence checker proved equal to the RTL. The rows marked with an asterisk were laid out again
on the RTL as submitted (after the flop-driven ``s_axis_tready``, the register file split, the tau estimate and the
timing cuts), and their cell column is the unit's synthesized count. The other rows are from the first layout runs,
counted after layout without fill and tap cells, on RTL that has not changed since in those units.

================  =======  ==========  ==========  ========  ==========  ========
unit              cells    area (um2)  setup WC    hold WC   setup BC    hold BC
================  =======  ==========  ==========  ========  ==========  ========
mfb_ingest *      2,885    970         718.15 ps   34.27 ps  769.27 ps   17.56 ps
mfb_ctx           7,204    918         863.70 ps   30.76 ps  1291.52 ps  24.03 ps
mfb_dec           1,299    182         342.06 ps   37.77 ps  582.15 ps   25.80 ps
mfb_fir *         38,724   6,482       407.73 ps   45.32 ps  1245.83 ps  18.72 ps
mfb_sel           1,835    239         1107.66 ps  32.67 ps  1398.59 ps  19.34 ps
mfb_peak *        20,663   3,715       600.19 ps   38.57 ps  1163.39 ps  17.54 ps
mfb_time *        2,928    529         453.92 ps   27.62 ps  1306.44 ps  18.79 ps
mfb_topk          24,660   3,578       298.12 ps   39.66 ps  1334.06 ps  19.51 ps
mfb_clus *        243,703  43,538      352.14 ps   41.80 ps  1091.20 ps  15.29 ps
mfb_out           11,078   1,587       284.14 ps   32.87 ps  1054.14 ps  19.88 ps
mfb_regs *        2,856    513         363.62 ps   31.49 ps  773.27 ps   29.64 ps
mfb_regs_ctrl *   151      28          633.69 ps   59.41 ps  732.52 ps   23.71 ps
mfb_regs_count *  3,236    520         369.36 ps   51.31 ps  609.84 ps   31.18 ps
================  =======  ==========  ==========  ========  ==========  ========

The area includes the two register file macros of ``mfb_ingest`` and the 17 RAM macros of ``mfb_clus``. The filter
bank's path that the synthesis timer shows at -121 ps meets the clock with 408 ps to spare once the unit is placed,
buffered and routed. A unit laid out alone meets its neighbours only through the port delays of ``syn/mfb.sdc``, so a
path that crosses units is checked against that budget and not as a whole. ``mfb_clus`` is far past 40,000 cells and
was laid out alone like every other unit, on two threads in about 70 minutes of a busy machine (synthesis 6 minutes,
floorplan 6, placement 30, clock tree 10, routing 6, reports and equivalence 7). ``mfb_norm`` (71,560 cells) was not
laid out in either build, and the reset synchronizer (four cells) was not laid out alone.

The large build's units were laid out the same way (``make pnr PNR_BUILD=large``), with the same outcome for each:
every net routed, no router DRC violation, no negative slack at either corner, and a routed netlist equal to the RTL.
The rows marked with an asterisk were laid out again on the RTL as submitted, and their cell column is the unit's
synthesized count. ``mfb_peak`` (44,033 cells) is past 40,000 cells and was laid out alone like every other unit.
``mfb_fir`` (157,480 cells), ``mfb_topk`` (111,197) and ``mfb_norm`` were not laid out in the large build.

``mfb_clus`` (301,276 cells) was laid out in the large build and fails. Every net is routed with no router DRC
violation, and setup has 381.42 ps to spare at WC and 1073.26 ps at BC, hold 18.66 ps at BC, but hold misses by
8.01 ps at WC. The failing path runs from the read data of the candidate FIFO's register file macro to
``u_fifo.out_head[39]``, whose clock arrives 245 ps after the macro's. Because the report check fails, the
equivalence check of that routed netlist was not run.

================  ======  ==========  ==========  ========  ==========  ========
unit              cells   area (um2)  setup WC    hold WC   setup BC    hold BC
================  ======  ==========  ==========  ========  ==========  ========
mfb_ingest *      2,887   960         720.23 ps   28.19 ps  770.26 ps   20.94 ps
mfb_ctx           7,296   923         820.62 ps   41.60 ps  1271.14 ps  25.00 ps
mfb_dec           1,540   216         408.94 ps   37.58 ps  613.69 ps   30.81 ps
mfb_sel           3,927   518         1071.52 ps  26.38 ps  1392.22 ps  19.18 ps
mfb_peak *        44,033  7,905       465.23 ps   47.90 ps  1110.47 ps  17.28 ps
mfb_time *        2,913   529         472.14 ps   30.40 ps  1293.15 ps  19.50 ps
mfb_out           11,078  1,587       284.14 ps   32.87 ps  1054.14 ps  19.88 ps
mfb_regs *        2,846   512         388.85 ps   30.76 ps  774.19 ps   30.01 ps
mfb_regs_ctrl *   151     28          633.69 ps   59.41 ps  732.52 ps   23.71 ps
mfb_regs_count *  3,236   520         369.36 ps   51.31 ps  609.84 ps   31.18 ps
================  ======  ==========  ==========  ========  ==========  ========

Gate level
----------

``make gls`` runs the small build's synthesized netlist from ``make synth`` in the simulator, with the platform's
cell models and the macro models, timing checks off, and every register starting unknown. ``gls_reset`` first checks
that the control outputs are unknown before any reset (all 16 were), holds reset for eight clocks, and then requires
every control output (valid, ready and ``irq`` of each port) to be known on every one of the next 200 clocks. It
passes. ``gls_traffic`` runs the top-level test ``test_single_series`` on the same netlist, with its scoreboard
against the reference model, and passes: 7 lists and 5 triggers equal to the model's. The 210 clocks of ``gls_reset``
took 145 s with the start-up, and ``gls_traffic`` took 29 minutes.
