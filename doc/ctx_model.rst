Context ordering models
=======================

The context manager reads a series' record before the series runs and writes it back after every unit has retired
its bank. Two Murphi models in ``dv/murphi`` check that this keeps the record of every series in order. We wrote them
before the RTL, at the smallest size where requests collide: two banks and one or two active series (each run
checks both counts). ``make model`` builds both with rumur and runs them outside CI.

============== ========================================================== =================== ========
model          what it holds                                              states              time
============== ========================================================== =================== ========
mfb_ctx_axi    AR, R, AW, W and B as messages, a memory that serves        1,181,498           13 s
               reads and lands write beats in any order, errors, reset
mfb_ctx_pipe   the bank table, the scheduler, two units and their banks,  1,928               < 1 s
               the load and writeback buses and the memory, per clock
============== ========================================================== =================== ========

Together they check four things:

* a fetch returns exactly the last record written for its series, so a continuous series is never seen as a gap;
* a bank is never loaded while a unit is using it or before its writeback has read it out;
* series start in header order, and a writeback gathers the results of the block that just ran;
* every state can reach further writebacks of every series (a liveness property), and no state is stuck.

In the message model, read data with no read outstanding, read data for a bank that is not loading, ``RLAST`` on the
wrong beat and a write response with no write outstanding are errors.

Abstractions
------------

A record is two beats, the first and the last, and its content is the block number that the next block must carry,
kept modulo 4. A beat that was never written stands for a wrong magic, series number or epoch. The units' beats in
between behave like the last beat. The message model runs the pipeline as free interleavings and allows one error
response and one reset per run. The pipeline model has no errors and no reset, uses two slots per series, and has two
units. Unit 0 retires on the end marker and unit 1 retires some clocks later, but before the end of the next series
(as ``mfb_norm`` does with its sorts and reciprocals). Write beats are always accepted, and the memory lands them
oldest first at any later clock.

The message model with three active series did not finish within five minutes and is not part of ``make model``. The
pipeline model passes with three series (7,674 states) and with four slots per series.

Decisions
---------

We had to fix these points to write the models, and the RTL follows them.

* Every read uses ID 0, so read bursts return in order, and a load pointer that toggles on every last beat names the
  bank being loaded. Writes also use ID 0, so responses return in order too.
* The two banks are used in strict turn. A fetch waits for the bank under the fetch pointer to be free, and the
  scheduler starts the bank under the start pointer. Both pointers toggle.
* A series number enters the table of unacknowledged writes when its writeback starts and leaves it on ``B``, oldest
  first. The bank itself is free once its last ``W`` beat has been sent. When the table is full the next writeback
  waits.
* The read-after-write check compares the header's series with every bank that is not free (loading, loaded, active,
  retiring, queued or writing) and with every entry of the unacknowledged table. There is no forwarding.
* A unit retires its bank on the series' end marker once its own work is done, never on the arrival of the next
  series.
* The manager holds one header at a time. Its series is compared with the tables on the clock after it
  arrives, and the fetch goes out on the next clock if nothing matched. A match cannot appear in between, because
  only the fetch itself adds entries.
* The unacknowledged table has two entries. With two banks a third writeback can only be waiting on a very late
  response, and it waits.
* An error response is counted once per read burst (whatever the number of error beats) and once per write
  response.
* A write error response is counted and flagged, and nothing is remembered per series. If the memory kept the old
  record, the next fetch loads it intact and the continuity check finds the expected index one block behind, so that
  block is a gap. If only some beats landed, the sequence numbers differ and the record is absent.

Findings
--------

==== =========================================================== ============================================ ==================================
case sequence                                                    fix                                          directed test
==== =========================================================== ============================================ ==================================
M1   One active series. The next header arrives while the        The check covers loading and loaded banks    ``test_next_header_during_load``
     current block's record is still loading or loaded but not   too, so the fetch waits for the write
     started. A check limited to active, in the pipeline,        response of the current block.
     retiring, queued and unacknowledged lets the fetch read
     the record that the current block will overwrite, so the
     next block is a gap. In the small build the whole block
     fits in the sample FIFO, so the header can come this
     early.
M2   One or two series. The check leaves out writes that have     The unacknowledged table is part of the      ``test_late_write_response``
     been sent but not answered. The memory serves the next       check.
     read between the beats of that write, so the record is
     torn (absent, a seed block) or stale (a gap). AXI gives
     no order between the read and write channels.
M3   One active series. A unit retires its bank only when the    Retire on the end marker.                    ``test_single_series_blocks``
     next series arrives. The next fetch waits for the
     writeback, the writeback for the retire and the retire
     for the next series, so nothing moves (deadlock).
M4   Two series. Unit 1 retires after the next series has        None needed. The bank stays out of the free   ``test_two_series_late_retire``
     started in the other bank. The late result must land in     pool until every unit has retired and the
     the old bank, and the writeback must wait for it.           writeback has read it out.
==== =========================================================== ============================================ ==================================

With two active series and two banks, the strict turn of the banks already keeps the series apart, and only the
unacknowledged table matters. With one active series every part of the check is needed (M1, M2).

A reset with the interconnect reset alongside leaves no message in flight. A record whose writeback was cut is then
torn (absent), or intact but one block behind (a gap). If the interconnect were not reset, a late ``R`` or ``B`` would
reach a manager with nothing outstanding, which the message model reports as an error.

Checks on the RTL
-----------------

Each finding above is a directed test in ``dv/unit/ctx/test_ctx.py``, run against an AXI memory with random
latency and backpressure. The bound checker ``mfb_ctx_checker`` carries the read-after-write order as concurrent SVA
in every unit test, both at the port (no read of an address with a write sent and not answered) and at the fetch
decision. It also runs its own CRC over every burst on the bus, so each writeback's check word and each presence
verdict is checked against the beats that were actually moved.

``dv/formal/mfb_ctx_raw.sby`` checks the same order with SymbiYosys on two series and records shortened to four
beats (the ``RECORD_BEATS`` parameter), with the memory, the scheduler and the retire pulses left free. Record data,
responses and verdicts are tied off because they cannot change the order. It is a bounded proof to depth 30, which
takes about a minute. A fetch of a series with an unanswered write, the fault of case M2, fails at step 26, so the
depth covers a whole fetch, run and writeback. Unbounded runs with PDR, on four-beat and on two-beat records, did not finish within 25 minutes.

============================================= ============================================= ========================
check                                         command                                       result
============================================= ============================================= ========================
Murphi models, one and two series             ``make model``                                2 passed, 0 failed
unit tests with the checker bound             ``make test-unit_ctx``                        12 of 12 passed in the
                                                                                            simulator and in
                                                                                            Verilator
line and branch coverage of the unit tests    ``make test-unit_ctx VERILATOR_COVERAGE=1``   100% of lines and
                                                                                            branches, 4 of 4 covers
read-after-write order, bounded, depth 30     ``make formal-mfb_ctx_raw``                   PASS
============================================= ============================================= ========================
