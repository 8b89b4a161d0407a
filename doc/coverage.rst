Coverage
========

We measure line and branch coverage of the RTL with Verilator, because the simulator counts neither. Every test that
is registered with ``_VERILATOR := 1`` (most unit tests, and the top-level cases chosen below) also runs on a
Verilator model, and when that model is built with ``--coverage-line`` the run writes its counts to ``coverage.dat``
in its own test folder. The check merges the files of all those runs, small and large builds together, and reports each file in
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
and compiled into the coverage models only. The coincidence stage's points are in
``dv/coverage/mfb_coin_plan_cover.sv``, bound into ``mfb_coin``, so that both its unit test and the top-level tests
count them. ``dv/coverage/cover_points.txt`` names every point of the plan, as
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
address and by the idle, swap-pending and bank state in the clock in which both its address and its data are in,
because the two channels are accepted independently. The gap verdict with a pending peak
pairs each verdict with the context record read before it, in read order, and takes the pending bit of every level's
peak look-back from that record as the specification lays it out. A list on the old bank is one whose header bank bit
differs from the bank for new block sets while a swap is pending.

Running it
----------

=============================================== ====================================================================
command                                         effect
=============================================== ====================================================================
``make test VERILATOR_COVERAGE=1``              runs every test, the Verilator runs on coverage models
``make coverage``                               builds the coverage models and runs only the Verilator entries, then
                                                both checks below
``make coverage-rtl``                           runs the Verilator entries, then merges their data, prints the table
                                                and records the result
``make coverage-covers``                        the same for the cover points
``make coverage-rtl COVERAGE_RERUN=0``          either check on the data already written, without running the
                                                entries again
``make coverage-choice``                        runs every top-level case on the coverage models and prints the
                                                Verilator case list chosen from their data (below)
=============================================== ====================================================================

Both checks wait for every Verilator entry to finish (the entries are their order-only prerequisites) and then read
their data. ``make ci`` runs the tests on coverage models and these checks after them. ``coverage-rtl`` fails when a
Verilator entry has no data, or when its data is older than any file in ``rtl/``, because such data measured another
design. The merged data, the per-file tables and the logs are placed in ``$(BUILD)/coverage/``.

Choosing the Verilator cases
----------------------------

Only a part of the top-level cases runs on Verilator in CI, and the list is chosen from coverage data. ``make
coverage-choice`` runs ``make coverage`` with every case of every test of ``mfb_top`` and ``mfb_vrb`` switched on,
whatever its registration says, so that each case writes its own data file and its entry records its wall time. It
then calls ``dv/coverage/choose_cases.py``, which reads only those data files and the times, and prints the choice.

The script counts points as the checks do: the line and branch points of ``rtl/*.v`` without the excluded lines, one
for each instance, and the plan's cover points summed over instances. The unit tests registered for Verilator and the
reset tests (``top_reset``, ``vrb_reset``) are always kept. Starting from their points, the script adds the case with the most
new points per second of wall time until every point that the whole set hits is hit, and then drops again, the
longest first, every chosen case whose points the others already hit. It prints what each chosen case alone adds, the
seconds of the chosen and of all cases, and the ``_VERILATOR`` and ``_VERILATOR_CASES`` lines of every test that had
cases to choose from, which are copied into the ``test.mk`` files by hand. The output is also kept in ``$(BUILD)/coverage/choice.txt``, and
``make coverage-choose`` prints it again from the data and times already written. The times are wall times, so on a
loaded machine two runs can rank cases of nearly equal worth differently.

The system test (``vrb_system``) is not part of the choice. Its wrapper holds a second instance of both blocks, whose
points are counted apart from those of the blocks' own tops, and its model would be a third build of the bank. Run
once on Verilator before the controller's last timing cuts, it passed, and with its data the totals fell to 95.1% of
the line and of the branch points, because it reaches only part of its own instances' points.

A new top-level test is taken into the next choice without any change to the procedure. A new case of a test whose
cases are listed runs on the simulator alone until the choice is made again.

Exclusions
----------

A line can be taken out of the figures only through ``dv/coverage/exclusions.txt``, one entry per line in the form
``rtl/<file>.v:<line>`` followed by the reason, and all points on that line are dropped. An entry of a file name alone
lets a file without points pass, and an entry without a reason fails the check. There are two kinds of entry. The
file ``rtl/mfb_top.v`` holds instances and wires only. The five line points of the CRC matrix function in
``rtl/mfb_ctx_crc.v`` are excluded because the function runs only at elaboration, to set a constant, so no
simulation ever executes it. Verilator reports these points at the first line of each block, and the entries name
those lines.

Measured figures
----------------

The line, branch and cover-point figures of the last complete ``.ci/run`` are given in the README (All blocks), and
``make coverage`` prints the figures of each file. ``vrb_reset.test_reset_in_mid_traffic`` resets only at a clock
where a write burst and a read burst are both open at the ports, so that it hits the controller's cover point of a
reset with both bursts outstanding (``mfb_vrb_plan_cover.c_reset_with_bursts_open``), which no other case reaches.

No test places the controller's ring base so that a slot address carries into the upper base bits
(``rtl/mfb_vrb_wr_addr.v`` line 69), in either build. That file therefore has 8 of 10 branch points.
