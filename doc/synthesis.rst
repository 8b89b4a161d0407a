Synthesis and layout
====================

Both builds are synthesized whole at the slow corner of ASAP7 (regular threshold cells, SS libraries) against one
clock of 2,604 ps, with the constraints in ``syn/mfb.sdc``. ``make synth`` runs the small build and
``make synth SYNTH_BUILD=large`` the large one. The units of ``mfb_top`` are kept as modules, so that the cell report
counts each one, while timing is still done over the whole block. The run writes its reports and a file of tables
(``tables.rst``) into ``build/synth/<build>/mfb_top``, and the tables below are copied from there.

Every figure here is from synthesis, before layout. Two timing figures come out of a run. The synthesis summary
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

The large build (``make synth SYNTH_BUILD=large``) finished as a whole, in about eight minutes on four threads. It has
788,262 cells, 120,933 square microns and 155,887 flops. The summary meets the clock with 48 ps to spare, and the
timer's worst path misses it by 191 ps, again in ``mfb_norm``.

============  =======  ==========  =======  ==========  ================  =============
unit          cells    area (um2)  flops    RAM macros  worst slack (ps)  cells on path
============  =======  ==========  =======  ==========  ================  =============
mfb_rst_sync  4        1           2        0           2412              1
mfb_ingest    2,627    846         677      2           782               31
mfb_ctx       5,269    744         1,349    0           1061              4
mfb_dec       1,188    186         317      0           359               27
mfb_norm      83,892   13,031      25,976   0           -191              49
mfb_fir       157,231  24,024      26,875   0           13                42
mfb_sel       2,418    392         984      0           1432              15
mfb_peak      20,546   3,247       5,446    0           342               28
mfb_time      2,779    438         815      0           -41               36
mfb_clus      384,793  58,473      59,130   19          -108              36
mfb_topk      111,908  17,165      30,448   6           257               47
mfb_out       9,272    1,422       2,596    0           502               44
mfb_regs      6,210    950         1,272    0           -16               43
whole block   788,262  120,933     155,887  27          -191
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
``mfb_norm``    large  ``scale_recip_s2[3]``                ``scale_part_low_s3[40]``           -191 ps  49
``mfb_clus``    large  ``u_table.valid_q[1]``               ``u_fifo.ram_count[6]``             -108 ps  36
``mfb_time``    large  ``bank_pipe[2]``                     ``time_ev_data[180]``               -41 ps   36
``mfb_regs``    large  ``aw_addr[5]``                       ``tail_step_q[20]``                 -16 ps   43
==============  =====  ===================================  ==================================  =======  =====

The normalizer's path is the 33-bit by 10-bit product of the level scaling. Splitting the reciprocal into shorter
parts, or keeping the partial products in carry-save form for one more stage, takes it under the clock. The
clustering path runs from the table's entry state through its ready into the candidate FIFO's pop and count. The
time unit adds the upper 34 bits of the time of arrival in the same clock as the bank select of the series
descriptor. The register file computes the ring tail step in the same clock as the write decode and the strobe merge.

The paths of ``mfb_fir`` (13 ps) and ``mfb_time`` in the small build (31 ps) pass with little margin.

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
carry store              ``mfb_clus``     beams x 64 x 221   4 x ``fakeram7_128x64``      16 x ``fakeram7_128x64``
record store             ``mfb_topk``     2K x 256           flops (2,048 bits)           6 x ``fakeregfile_32x46``
=======================  ===============  =================  ===========================  =========================

The carry store is single-ported because a beam's carried clusters are written as the block set closes and read
back as the next one opens, never both at once. The large carry store is four rows of four macros, with the row of a
read registered to steer the read data.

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

* ``mfb_clus`` is 376,503 cells (69% of the small build) and 384,793 cells in the large one. Its table holds 28,544
  flop bits and its merge tree 27,528. The merge tree is being replaced by a serial fold.
* ``mfb_norm`` is 70,508 cells and 22,188 flops in the small build (83,892 and 25,976 in the large one). Its 32-input
  sort network is pipelined at every level, yet it sorts only twice per level and series block, twelve times in
  some 2,000 clocks in the large build. A network that reuses one level of compare-exchange cells over several clocks would do.
* ``mfb_topk`` is 111,908 cells and 30,448 flops in the large build, for one merge of 16 new clusters into the 16
  kept ones per beam and block set. Its bitonic sort and merge are pipelined at every level, while a list arrives at
  most once per block set and beam. Folding the networks the same way would save most of it.

Port to port
------------

No path may run from an input port to an output port. The synthesis run times every path from ``all_inputs`` to
``all_outputs`` of the flat netlist (``port_to_port.txt`` in the run folder). Both builds show exactly one such path,
from ``s_axis_tuser[0]`` through three cells of ``mfb_ingest`` to ``s_axis_tready``, with 706 ps of slack. Once ``s_axis_tready`` is driven from a flop, the same report must list no path. That run has
not been made yet.
