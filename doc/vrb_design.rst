Voltage ring-buffer controller design
=====================================

The controller has two independent halves that meet only in the per-beam frame state. The write half (``mfb_vrb_in``
and ``mfb_vrb_wr``) frames voltage packets, tracks every beam's frames and writes each packet and its tag to the ring.
The read half (``mfb_vrb_trig``, ``mfb_vrb_rd`` and ``mfb_vrb_dump``) turns each trigger into channel windows, reads
the packets of each window and formats the dump stream. ``mfb_vrb_regs`` holds the registers and counters, and
``mfb_vrb`` connects the units. The RAM wrappers (``mfb_ram_sp``, ``mfb_ram_1r1w``) and the reset synchronizer
(``mfb_rst_sync``) are the ones of the matched-filter bank.

::

   s_axis_volt ─> in ─> wr ─> m_axi aw/w/b
                   │     │
                   └─────┴─ frame state (newest, start, restarts, landed) ─┐
                                                                          ▼
   s_axis_trig ─> trig ─ windows ─> rd <─> m_axi ar/r
                    ▲               │
            delay table             └─ items ─> dump ─> m_axis_dump
                    │
   s_axil <─> regs ─┴─ configuration, status, counter events, irq


Units
-----

================ ===========================================================================================
unit             job
================ ===========================================================================================
``mfb_vrb_in``   framing, per-beam frame tracking, store-and-forward packet FIFO of two packets
``mfb_vrb_wr``   data burst, tag after the data's OKAY, in-order response tracking, landed frame per beam
``mfb_vrb_trig`` trigger queue, reference time, one channel window a clock, delay table
``mfb_vrb_rd``   dump sequencer with the read rules, wait, reads with room reserved, recheck
``mfb_vrb_dump`` dump stream beats, state counts, trailer, sequence number
``mfb_vrb_regs`` AXI4-Lite registers, counters, interrupt, delay table port
``mfb_vrb``      top
================ ===========================================================================================

Interfaces between units
------------------------

Every signal is named after the unit that drives it. Frame numbers are ``VRB_FRAME_W`` bits (the sample index
without its low ``VRB_SAMPLE_SHIFT`` bits). Per-beam vectors hold beam b at bits ``b * width`` up.

Configuration from ``mfb_vrb_regs``. Registers that need idle or drained never change while a unit uses them.

========================== ========================= ==================================================================
signal                     width                     meaning
========================== ========================= ==================================================================
``regs_enable``            1                         ``CTRL.enable``
``regs_start``             1                         high in exactly the first clock in which ``regs_enable`` is 1
``regs_epoch``             16                        ``EPOCH``
``regs_f``                 5                         ``F``
``regs_data_base``         64                        ``DATA_BASE``, bits below P zero
``regs_tag_base``          64                        ``TAG_BASE``, bits 3:0 zero
``regs_ratio``             24                        ``RATIO``
``regs_offset``            64                        ``OFFSET``
``regs_pre``               32                        ``PRE``
``regs_post``              32                        ``POST``
``regs_wait_limit``        32                        ``WAIT_LIMIT``
``regs_delay_we``          1                         write ``regs_delay_wdata`` to ``regs_delay_addr``
``regs_delay_re``          1                         read ``regs_delay_addr``, data on ``trig_delay_rdata`` a clock later
``regs_delay_addr``        ``VRB_CHANNEL_W``         delay table address
``regs_delay_wdata``       24                        delay table word
========================== ========================= ==================================================================

Frame state from the write half to ``mfb_vrb_rd``. A header accepted at a clock edge shows here after the next edge.

========================== ========================= ==================================================================
signal                     width                     meaning
========================== ========================= ==================================================================
``in_beam_live``           ``VRB_BEAMS``             beam has had a packet since enable
``in_beam_newest``         ``VRB_BEAMS*FRAME_W``     newest frame N
``in_beam_start``          ``VRB_BEAMS*FRAME_W``     frame R at which the beam last started afresh
``in_beam_restarts``       ``VRB_BEAMS*8``           restart count
``wr_beam_landed_valid``   ``VRB_BEAMS``             some frame of the beam has landed since it last started afresh
``wr_beam_landed``         ``VRB_BEAMS*FRAME_W``     frame k has landed when valid and ``k <= landed``
========================== ========================= ==================================================================

Windows from ``mfb_vrb_trig`` to ``mfb_vrb_rd``, valid and ready. A dump is one start item and then one channel item
per channel in ascending order, the last one marked.

========================== ========================= ==================================================================
signal                     width                     meaning
========================== ========================= ==================================================================
``trig_win_valid``         1                         item offered
``rd_win_ready``           1                         item taken
``trig_win_start``         1                         start item, else channel item
``trig_win_words``         128                       start: trigger word 1 in 127:64 and word 0 in 63:0
``trig_win_ref``           64                        start: reference voltage sample t
``trig_win_beam``          ``VRB_BEAM_W``            beam of the dump
``trig_win_channel``       ``VRB_CHANNEL_W``         channel: channel number
``trig_win_frame``         ``VRB_FRAME_W``           channel: first frame of the window
``trig_win_frames``        ``VRB_COUNT_W``           channel: number of frames, 1 to MAXP
``trig_win_cut``           1                         channel: the range was cut
``trig_win_last``          1                         channel: last channel of the dump
========================== ========================= ==================================================================

Items from ``mfb_vrb_rd`` to ``mfb_vrb_dump``, valid and ready, in dump stream order. A start item becomes the two
header beats, an end item the trailer.

========================== ========================= ==================================================================
signal                     width                     meaning
========================== ========================= ==================================================================
``rd_item_valid``          1                         item offered
``dump_item_ready``        1                         item taken
``rd_item_kind``           2                         ``VRB_KIND_HEADER`` start, ``VRB_KIND_PACKET``, ``VRB_KIND_DATA``,
                                                     ``VRB_KIND_TRAILER`` end
``rd_item_data``           128                       data beat, or the trigger words of a start item
``rd_item_ref``            64                        start: reference voltage sample t
``rd_item_index``          64                        packet: index of its first voltage sample
``rd_item_channel``        ``VRB_CHANNEL_W``         packet: channel
``rd_item_beam``           ``VRB_BEAM_W``            packet: beam
``rd_item_state``          3                         packet: state
``rd_item_cut``            1                         end: some channel of the dump was cut
========================== ========================= ==================================================================

Status and events to ``mfb_vrb_regs``. Each event is a one-clock pulse, counted once, except the framing count.
A busy signal stays set until the unit's last item has been taken by the next unit, so idle and drained have no gap.

========================== ========================= ==================================================================
signal                     width                     meaning
========================== ========================= ==================================================================
``in_busy``                1                         a packet is in the FIFO or being received
``wr_busy``                1                         a write is in flight
``trig_busy``              1                         a trigger is queued or its windows are being formed
``rd_busy``                1                         a dump is being read
``rd_waiting``             1                         the reader waits for a frame
``dump_busy``              1                         a dump has started and its trailer has not been accepted
``trig_delay_rdata``       24                        delay table read data
``in_cnt_framing``         2                         framing errors this clock (0 to 2)
``in_cnt_room``            1                         packet dropped for room
``in_cnt_late``            1                         late packet
``in_cnt_gap``             1                         gap
``in_cnt_idle``            1                         packet dropped while disabled
``wr_cnt_pkt``             1                         tag write OKAY
``wr_cnt_err``             1                         write error response
``trig_cnt_queued``        1                         trigger queued
``trig_cnt_drop``          1                         trigger dropped
``rd_cnt_rd_err``          1                         read burst with an error response
``dump_cnt_dump``          1                         trailer accepted
``dump_cnt_cut``           1                         trailer of a cut dump accepted
``dump_cnt_state_valid``   1                         a packet beat was accepted
``dump_cnt_state``         3                         its state
========================== ========================= ==================================================================

``regs`` forms idle as ``!trig_busy && !rd_busy && !dump_busy`` and drained as idle with the enable clear and
``!in_busy && !wr_busy``.

Registers
---------

``mfb_vrb_regs`` is the AXI4-Lite slave, and it also owns the counters and the interrupt. The address and data channels
are taken independently and held until both have arrived. A write is decided and committed at the clock edge at which
the later of the two is accepted, and ``bvalid`` rises at that edge. Neither channel is taken while a response waits,
so a write never completes between handshakes. We commit at the accepting edge rather than a clock later because a
trigger accepted at the same edge must see the new window registers, and the trigger unit reads them from the next
clock on. The check and the commit are one level of address decode and a byte merge from the bus inputs, which we
expect to fit in the two thirds of the clock that the port constraints leave. The unit has not been synthesized yet.

Reads take their address into a register and answer a clock later from a multiplexer of the named registers and the
counters. The named registers sit in 32-bit slots indexed by address bits 6:2, and the counters in another 32 slots
indexed by the same bits, so one slot number serves both. A read of an unmapped address answers SLVERR with zero
just as quickly.

The delay table lives in the trigger unit's single-port RAM, and the registers reach it only while the block is idle,
so they never meet a sweep read. The port works as follows.

* A committed write of ``DELAY_DATA`` raises ``regs_delay_we`` for one clock after the accepting edge, with the
  current ``DELAY_INDEX`` on ``regs_delay_addr``, and steps the index.
* An accepted read of ``DELAY_DATA`` raises ``regs_delay_re`` for one clock after the accepting edge. When a table
  write takes the port in that clock, the read waits one clock more. Either way it uses the index as any write at its
  own edge left it, so a read and a write accepted together behave as if the write came first.
* The read data is taken from ``trig_delay_rdata`` in the clock after ``regs_delay_re``, sign-extended, and offered
  on R at the next edge.

``regs_delay_we`` and ``regs_delay_re`` are never high together. A trigger accepted at the edge of a table access can
start its sweep only after the reference time has been formed, several clocks later, so the port is free by then.

Each counter is a 32-bit saturating adder of its event, and ``CNT_FRAMING`` adds up to two a clock. The five
packet-state counters decode ``dump_cnt_state`` when ``dump_cnt_state_valid`` is high. A committed write of
``CTRL[4]`` clears every counter at its edge, so an event in the clock before that edge is lost. ``IRQ_STATUS`` is set
by ``dump_cnt_dump`` (dump done), by ``in_cnt_room`` and ``trig_cnt_drop`` (drop) and by ``wr_cnt_err`` and
``rd_cnt_rd_err`` (error). A set in the same clock as a clear wins.

``regs_start`` rises with ``regs_enable`` when a write sets the enable while the block is drained, so both are first
seen high in the same clock. The register file's checker (``mfb_vrb_regs_checker``) watches both bus handshakes, every
refusal rule against the state before the accepting edge, the delay table port, the interrupt bits and the counters.

Reader
------

The reader turns window items into packet reads and dump items. A walker (``mfb_vrb_rd_walk``) expands each
channel item into one entry per frame, one a clock, and frames a dump with a header entry and a trailer entry that
carries the OR of the channels' cut flags. The trigger words and the reference sample wait in the walker's holding
register until the header item has been taken, so the next dump's start item waits for that too.

Entries go into a pending queue of four and from there through a three-stage check of rules 1 and 2. The first
stage samples the beam's frame state, the second and third compare frame numbers in two halves
(``mfb_vrb_rd_rule``) and form the tag and data addresses, and the third decides. A decision that cannot be carried
out, because the frame has not landed or because the read buffer, the AR registers or the decided queue has no room,
is not held. The entry is checked again from the first stage, with the entries behind it, so every decision rests on
a frame state at most three clocks old. A packet that waits is therefore checked every three clocks.

==================== ===================================================================================================
decision             action
==================== ===================================================================================================
expired              entry queued as expired, no read
landed               read slot taken, restart count of the sample kept with it, tag and data reads issued
not landed           waits while enabled and within the dump's wait budget, otherwise queued as not written
header, trailer      queued, and a header resets the wait budget
==================== ===================================================================================================

The restart count that the recheck compares against is the one sampled with the decision, which is what the
specification calls the count at issue. The wait budget starts at the dump's first wait decision and counts every
clock from there, whether or not a packet is waiting.

A landed packet takes the next of ``VRB_RD_PACKETS`` read slots, in ring order. Its tag read and data read go out
back to back, and a second decided pair waits in the next registers, so the decision never looks at ``arready``.
Responses come back in order (one ID), so the receive side follows the slots in the same ring order. The tag beat is
compared with the expected tag a clock later, the data beats go into the slot's rows of the read buffer
(``mfb_ram_1r1w``, macros in the large build), and an error response on any beat marks the slot. When the last data
beat is accepted, the beam's frame state is sampled at the next edge, which is exactly the state left by the headers
accepted before that beat, and rule 1 and the restart count are tested again over the next two clocks.

Decided entries wait in a queue of ``2 * VRB_RD_PACKETS`` in visiting order. The item register takes the head entry
once it is known (for a read, once its recheck is done) and, for a valid packet, its D data beats straight from the
read buffer. The buffer read is issued at the edge that loads a data item, so the buffer's output register is the item
data and a stalled dump stream leaves it in place. A slot is free again once its last data beat has been read out or
its packet item loaded.

=================================== ========== ==========
size                                large      small
=================================== ========== ==========
read slots (``VRB_RD_PACKETS``)     8          4
read buffer (128-bit words)         128        16
decided queue                       16         8
pending queue                       4          4
=================================== ========== ==========

For example, in the small build with F = 4, a channel window of frames 1,982 to 1,989 on a beam with N = 2,000 and
landed frame 1,996 gives three expired entries (1,982 to 1,984 are 16 or more below N) and five reads. If a header
for frame 2,005 is accepted while frame 1,989 is being read, 2,005 - 1,989 = 16, so 1,989 is reported expired at its
recheck whatever its tag says.

Timing
~~~~~~

We reasoned about each stage against the 2,604 ps clock but have not synthesized the reader yet. The widest
arithmetic is a 30-bit compare or subtraction per stage in the rule compares (frame numbers are split in two halves,
and the high half of N - k is formed for both borrows), and the 32-bit low and high halves of the two address adds
in consecutive stages. The beam multiplexers are at most 8 to 1 and come straight after a register. The tag compare
is a 4 or 8 to 1 multiplexer of the slot's fields and a 128-bit equality in one stage. The decision uses only
registered state, and the bus inputs ``arready``, ``rvalid`` and ``dump_item_ready`` drive only register enables and
the buffer ports. ``rd_item_data`` is the read buffer's output through one multiplexer.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/vrb_rd``, ``make test-unit_vrb_rd`` and ``make test-unit_vrb_rd_large``) drives
window items and the frame state, answers reads from a memory with 100 clocks of latency, random gaps and injected
error responses, and compares every item with a Python implementation of the four rules. Rules 1 and 2 are checked
at the clocks where the reader could have sampled the state, and the recheck at the exact clock the specification
gives. Directed cases cover expiry at the recheck (including a header that shows exactly at the clock after the last
data beat, and one that shows a clock later and must not count), a restart during a read, a wait that lands, a wait
that runs out, a disable during a wait and a reset in mid-dump. Random dumps run with the frame state moving and with
restarts below and above the newest frame.

The bound checker (``mfb_vrb_rd_checker``) asserts the handshakes, the read burst shapes and their order, the room
in the read buffer, at most ``VRB_RD_PACKETS`` packets in flight, the error count, items that follow the accepted
windows exactly, and that no packet is reported valid when the frame state showed its slot reused (a restart, or
N >= k + 2^F) at any clock from its tag read to the sample after its last data beat.

``dv/formal/mfb_vrb_rd_reuse.sby`` (``make formal-mfb_vrb_rd_reuse``) checks the same property with explicit writes,
on build sizes of its own (two channels, two data beats a packet, two reads ahead) with F = 2. The harness lets beam
0's frame state move as the write half may move it, lets a write reach any slot whose frame the frame state has shown
and which has not landed, and lets the memory answer with any timing, data and response. It asserts that a watched
read whose slot was written between its tag read and its last data beat is not reported valid, and that the watched
packet's item is its own. The check is bounded at 21 steps (clocks 0 to 20 after the reset), and the cover job
(``mfb_vrb_rd_reuse_cover.sby``) finds the first watched packet shown at clock 18. So it covers every timing of
writes, frame-state changes and responses around the first reads of a dump, but not long runs with many reads in
flight, which the checker's property covers in simulation. The job takes about six minutes, and each further clock
roughly doubles the solver's time. With the recheck's expiry test removed from a copy of the RTL, the job finds a
counterexample.

================================================ =========== =====================================================
result                                           figure      measured by
================================================ =========== =====================================================
R beats a clock, large build, 100-clock latency  0.972       ``make test-unit_vrb_rd_large`` (``test_read_rate``)
budget of the specification                      0.90
================================================ =========== =====================================================
