Coverage
========

We measure line and branch coverage of the RTL with Verilator, because the simulator counts neither. Every test that
is registered with ``_VERILATOR := 1`` (the top-level tests and most unit tests) also runs on a Verilator model, and
when that model is built with ``--coverage-line`` the run writes its counts to ``coverage.dat`` in its own test
folder. The check merges the files of all those runs, small and large builds together, and reports each file in
``rtl/`` and the total over them. The requirement is 90% of the lines and 90% of the branches, and the check passes
only when both totals reach it.

What is counted
---------------

Only ``rtl/*.v`` is counted. The bound checkers are switched off at compile time (``dv/coverage.vlt``), and the test
wrappers, which carry points of their own, are left out of the report.

Verilator's line point is a block of statements that always run together, so a ``line`` figure of 40/42 means 40 of
42 such blocks ran at least once, not 40 source lines. A branch point is one arm of an ``if``, a ``case`` item or one
side of a ``?:``, and an ``if`` without an ``else`` still has two points. The cover points below are not part of
either figure.

A file that no run compiled has no points at all. It is reported as having no coverage data and fails the check,
because leaving it out would raise the total.

Cover points
------------

The test plan's cover points are ``cover property`` statements, which Verilator counts with ``--coverage-user`` and
writes to the same data files as user points. Most sit in the unit checkers in ``dv/sva``. The ones that need
signals of several units, or of the ports, are in ``dv/coverage/mfb_plan_cover.sv``, which is bound into ``mfb_top``
and compiled into the coverage models only. ``dv/coverage/cover_points.txt`` names every point of the plan, as
``<checker module>.<cover label>``, with the plan's words beside it. The check ``coverage-covers`` adds up each
point's hits over every instance and every Verilator run, lists the runs that hit it, and fails on a point that no
run hits or that is missing from the data. Cover properties of the checkers that the plan does not name are printed
with their hits but do not decide the check. A point that no test hits yet stays in the list and is named in
``dv/known_failures.txt`` with its reason, so that every run reports it as a known failure until a test hits it.

Two of the plan's points need signals inside a unit, which the unit's bind passes to its checker. A merge of three
or more clustering entries (``mfb_clus_checker.cover_merge_three``) is the commit of a candidate that linked at least
three table entries, after its fold. The clip fallback (``mfb_norm_checker.c_clip_fallback``) is a level launched to
the statistics while clipping is on (a non-seed block with k above zero) and more than 16 of its 32 strided samples
lie beyond one limit, so the median and MAD are taken over the unclipped values. In our runs ``unit_clus`` hits the
first and ``unit_norm`` the second.

Three points are observed from outside the unit that decides them. A refused register write is classified by its
address and by the idle, swap-pending and bank state when its data was accepted. The gap verdict with a pending peak
pairs each verdict with the context record read before it, in read order, and takes the pending bit of every level's
peak look-back from that record as the specification lays it out. A list on the old bank is one whose header bank bit
differs from the bank for new block sets while a swap is pending.

Running it
----------

=========================================== ========================================================================
command                                     effect
=========================================== ========================================================================
``make test VERILATOR_COVERAGE=1``          runs every test, the Verilator runs on coverage models
``make coverage``                           builds the coverage models and runs only the Verilator entries, then
                                            both checks below
``make coverage-rtl``                       merges the data already written, prints the table and records the result
``make coverage-covers``                    reports the cover points from the data already written
=========================================== ========================================================================

Both checks wait for every Verilator entry to finish (the entries are their order-only prerequisites) and then read
their data. ``make ci`` runs the tests on coverage models and these checks after them. ``coverage-rtl`` fails when a
Verilator entry has no data, or when its data is older than any file in ``rtl/``, because such data measured another
design. The merged data, the per-file tables and the logs are placed in ``$(BUILD)/coverage/``.

Exclusions
----------

A line can be taken out of the figures only through ``dv/coverage/exclusions.txt``, one entry per line in the form
``rtl/<file>.v:<line>`` followed by the reason, and all points on that line are dropped. An entry of a file name alone
lets a file without points pass, and an entry without a reason fails the check. The only entry is ``rtl/mfb_top.v``,
which holds instances and wires only.

Measured figures
----------------

The figures below come from one run of ``make coverage`` on the small build's unit tests and the
``review_datapath`` top-level test. The other top-level tests and ``unit_clus`` had not written data when the run
was cut off, so the check failed as it should, and these figures are not the sign-off result. The top-level runs add
points in every unit, so we expect the total to rise, mostly in ``mfb_regs.v`` and ``mfb_clus.v``.

==================== =============== ===============
file                 lines           branches
==================== =============== ===============
mfb_bitonic_merge.v  12/12 (100%)    32/32 (100%)
mfb_bitonic_sort.v   8/8 (100%)      24/24 (100%)
mfb_clus.v           13/16 (81.2%)   61/72 (84.7%)
mfb_clus_align.v     1/1 (100%)      2/2 (100%)
mfb_clus_fifo.v      3/3 (100%)      12/14 (85.7%)
mfb_clus_merge.v     1/1 (100%)      no branches
mfb_clus_table.v     30/30 (100%)    41/42 (97.6%)
mfb_clus_union.v     6/6 (100%)      42/42 (100%)
mfb_ctx.v            58/58 (100%)    199/200 (99.5%)
mfb_dec.v            42/42 (100%)    64/64 (100%)
mfb_fir.v            74/74 (100%)    75/76 (98.7%)
mfb_fir_tree.v       2/2 (100%)      no branches
mfb_ingest.v         59/60 (98.3%)   106/108 (98.1%)
mfb_norm.v           71/72 (98.6%)   130/132 (98.5%)
mfb_norm_div.v       8/8 (100%)      20/20 (100%)
mfb_norm_stats.v     22/22 (100%)    32/32 (100%)
mfb_oem_sort32.v     6/6 (100%)      18/18 (100%)
mfb_out.v            7/7 (100%)      46/50 (92.0%)
mfb_peak.v           52/52 (100%)    100/100 (100%)
mfb_peak_div.v       4/4 (100%)      4/4 (100%)
mfb_ram_1r1w.v       5/5 (100%)      20/20 (100%)
mfb_ram_sp.v         1/1 (100%)      3/4 (75.0%)
mfb_regs.v           84/114 (73.7%)  60/68 (88.2%)
mfb_rst_sync.v       1/1 (100%)      2/2 (100%)
mfb_sel.v            10/10 (100%)    12/12 (100%)
mfb_time.v           48/48 (100%)    36/36 (100%)
mfb_top.v            excluded        excluded
mfb_topk.v           36/38 (94.7%)   76/84 (90.5%)
total                664/701 (94.7%) 1217/1258 (96.7%)
==================== =============== ===============
