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

Write half
----------

The write half takes the voltage stream without ever stalling it. ``mfb_vrb_in`` frames the packets, keeps every
beam's frame state and holds up to two packets in a store-and-forward FIFO. ``mfb_vrb_wr`` writes each complete packet
to its slot as one data burst and then its tag, and keeps the landed frame of every beam. The two units are joined
by the signals below, which only the write half uses.

========================== ========================= ==================================================================
signal                     width                     meaning
========================== ========================= ==================================================================
``in_beam_prev``           ``VRB_BEAMS*FRAME_W``     newest frame less one, N - 1
``in_beam_span``           ``VRB_BEAMS``             N is at least R + 2, so frame N - 2 can have landed
``in_acc_valid``           1                         a header was taken into the frame state (not idle, late or
                                                     malformed), shown in the same clock as its frame state
``in_acc_beam``            ``VRB_BEAM_W``            its beam
``in_acc_fresh``           1                         it started the beam afresh
``in_acc_shift``           2                         it moved N by 0, 1, or 2 and more
``in_acc_keep``            1                         its packet took a place in the FIFO
``in_acc_class``           1                         its frame is N - 1 rather than N
``in_drop_valid``          1                         a kept packet was ended short
``in_drop_beam``           ``VRB_BEAM_W``            its beam
``in_drop_class``          1                         its frame was N - 1 when it was accepted
``in_pkt_valid``           1                         the oldest complete packet not yet taken is offered
``wr_pkt_ready``           1                         the writer takes it and offers its data burst on AW
``in_pkt_beam``            ``VRB_BEAM_W``            packet beam
``in_pkt_channel``         ``VRB_CHANNEL_W``         packet channel
``in_pkt_frame``           ``VRB_FRAME_W``           packet frame
``in_pkt_restarts``        8                         the beam's restart count after its header
``in_pkt_class``           1                         its frame was N - 1 when it was accepted
``in_pkt_span``            1                         ``in_beam_span`` of its beam after its header
``in_beat_valid``          1                         a data beat is offered, packets in order
``wr_beat_ready``          1                         the beat is taken by the W channel
``in_beat_data``           128                       the beat
``in_beat_last``           1                         the packet's D-th beat
========================== ========================= ==================================================================

Intake
~~~~~~

``s_axis_volt_tready`` comes from a flop that rises at the second edge after reset and stays high. A header beat
is captured at the edge that accepts it, together with its frame plus and minus one and the enable, and it is checked
against its beam in the next clock. The beam's newest frame, start, restart count and the keep decision register at
the edge after that, so a header accepted at edge E shows on ``in_beam_*`` from edge E + 1, as the reader's recheck
expects. Because every header is checked against the state left by the one before it, two headers in consecutive
clocks need no forwarding.

The check compares the frame with N in three magnitude comparators (k + 1 < N for late, k > N, and k - 1 > N for a
gap) and one equality, all 60 bits wide in the small build and 58 in the large. We precompute k + 1 and k - 1 in the
capture clock, where the header comes straight from the port with a third of the clock used by its input delay, so
the check clock holds only the beam multiplexer, the comparators and the state update. ``regs_start`` clears every
beam's live flag at the edge at which it is high, which is the first edge at which a header can see the new enable.

Data beats pass through one register, so a beat is written to the FIFO RAM only once its packet's keep decision has
registered. The FIFO has two places of D beats each behind ``mfb_ram_1r1w`` (128 by 8 words in the small build and
128 by 32 in the large, which is 4,096 bits and so still flops). A kept header takes a place at the edge of its
decision. The place is freed when a header ends the packet short, or when its last beat is read out towards the W
channel. A header finds room when fewer than two places are held after its own edge, so with W held off two packets
wait and every later one is dropped for room. A header that ends the previous packet short in the clock in which
that packet's keep decision would register cancels the allocation, and the writer then sees the packet as not kept
rather than as kept and dropped.

The read side reads one beat a clock into the RAM's output register whenever that register is empty or being taken.
The descriptor of a packet is offered once its D-th beat has been accepted, so nothing of a short packet reaches the
bus.

Writer
~~~~~~

The writer has one AW register. A complete packet from the intake takes it first, and a tag whose data was answered
OKAY takes it when no packet is waiting, because a packet that waits can cost the next header its room while a tag
that waits only delays a landed frame. Each offered burst is entered in two order queues: a four-entry W order, which
steers the W channel between the intake's beats and a four-entry queue of tag words, and a B order as deep as the
ring. W beats follow a burst as soon as it is offered on AW, which AXI allows, and the responses are matched against
the B order because one ID keeps them in order.

Every packet takes an entry of a ring of ``VRB_WR_PACKETS`` when its data burst is offered. Two copies of its fields
are written then, one for its tag and one for its retirement. A data OKAY puts the entry on a tag queue, from which the
tag RAM is read one entry ahead of the AW register. A data error or the tag's response ends the entry, and entries
retire in ring order as their ends come in, so an entry that failed early waits for those ahead of it.

The slot address is formed in one clock from the packet's fields. The frame's low F bits are masked, the beam
shifted by F is taken from a small table, the channel is appended, and the slot is added to the base above its
alignment bits. The upper base bits take a precomputed increment when the add carries, so no adder is wider than the
slot (37 bits in the large build). The mask, the beam table and the incremented base are registered from the ring
settings, which change only while the block is drained.

A packet is in flight from its data burst to its tag's response. At 100 clocks of latency that is D beats, 100
clocks, a few clocks to stage and offer the tag, and 100 more, about 210 clocks in the small build and 225 in the
large. One packet arrives every D + 1 clocks at full rate, so the small build needs about 42 entries and the large
about 13. The small build has 64 (a power of two, which keeps every ring read inside its array), and the large keeps
16. ``make test-unit_vrb_wr`` and ``make test-unit_vrb_wr_large`` saw at most 43 and 14 entries in use at full rate
with 100 clocks of latency, with no packet dropped for room.

Landed frames
~~~~~~~~~~~~~

Frame k of a beam has landed when N is at least k + 2 and every accepted packet of the beam with a frame of at most k
has ended. We keep four counts per beam of the packets accepted and not yet ended: those of frame N, of frame N - 1,
of older frames, and of packets accepted before the beam last started afresh. The intake's events move them (a shift
of N turns newest into previous and previous into older), and each retiring entry is counted off against the frame
state of its clock. While the older and earlier counts are both zero, every packet still waited for is of an open
frame, so N - 2 has landed exactly as defined. This is the usual case when whole frames arrive channel by channel.

When older packets are still in flight, as with a few channels a frame at full rate, the landed frame comes from
retirement instead. Entries retire in packet order, so when a packet of the current start retires, everything
accepted before it has ended and everything after it is of a frame no lower than its own newest frame less one. Its
newest frame less two has then landed. The landed frame takes the larger of the two and never moves back within a
start. The landed frame can lag the definition by a few clocks after a response, and by up to a packet's lifetime when
older frames are in flight, but it is never ahead of it. A fresh start clears the beam's landed frame in the clock in
which its new frame state shows, and a beam that is not live has none.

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

The units have not been synthesized, so these are estimates from the usual stage delays at the slow corner (a 32-bit
add about 1.1 ns). By stage: the header check is a beam multiplexer and 60-bit comparators, about
1.6 ns with the state update; the data path has no logic between its registers and the RAM; the address clock holds
a table multiplexer, a 37-bit add and a carry select, about 1.5 ns; the retirement computes the newest frame of the
entry (a 60-bit increment) in one clock and compares it with the landed frame in the next; the landed output is
registered after a 60-bit decrement. ``m_axi_wready`` reaches the FIFO's read enable through a few gates, and
``m_axi_wdata`` is a two-way multiplexer of registers.

We reasoned about each stage against the 2,604 ps clock but have not synthesized the reader yet. The widest
arithmetic is a 30-bit compare or subtraction per stage in the rule compares (frame numbers are split in two halves,
and the high half of N - k is formed for both borrows), and the 32-bit low and high halves of the two address adds
in consecutive stages. The beam multiplexers are at most 8 to 1 and come straight after a register. The tag compare
is a 4 or 8 to 1 multiplexer of the slot's fields and a 128-bit equality in one stage. The decision uses only
registered state, and the bus inputs ``arready``, ``rvalid`` and ``dump_item_ready`` drive only register enables and
the buffer ports. ``rd_item_data`` is the read buffer's output through one multiplexer.

Verification
~~~~~~~~~~~~

The bound checkers (``mfb_vrb_in_checker``, ``mfb_vrb_wr_checker``) check the stream opening, the FIFO places, both
handshakes between the units, AW and W stability, W beats against the bursts offered on AW, tags only for entries
whose data was answered OKAY, the burst shapes, every write inside its beam's ring, and landed frames at least two
behind N and never moving back within a start. ``make formal-mfb_vrb_wr_ring`` proves the ring property of the small
build's writer by k-induction at depth 8, against free packets, free bus responses and any fixed ring settings.

``make test-unit_vrb_wr`` runs the two units together against a memory that answers each burst 100 clocks after its
last beat, with injectable errors and stalls. An expectation written from the interface specification follows the
stream as accepted and checks every write's address and data, the order of the tags, the frame state in every clock,
every counter event, and that no landed frame is ever ahead of its definition or short of it at rest. The cases are
full rate, error responses, framing faults mixed with disable and re-enable, a held W channel, and drawn latencies
with stalls, errors and restarts.

The unit testbench (``dv/unit/vrb_rd``, ``make test-unit_vrb_rd`` and ``make test-unit_vrb_rd_large``) drives
window items and the frame state, answers reads from a memory with 100 clocks of latency, random gaps and injected
error responses, and compares every item with a Python implementation of the four rules. Rules 1 and 2 are checked
at the clocks where the reader could have sampled the state, and the recheck at the exact clock the specification
gives. Directed cases cover expiry at the recheck, a restart during a read, a wait that lands, a wait that runs out,
a disable during a wait and a reset in mid-dump.

The bound checker (``mfb_vrb_rd_checker``) asserts the handshakes, the read burst shapes and their order, the room
in the read buffer, at most ``VRB_RD_PACKETS`` packets in flight, the error count, items that follow the accepted
windows exactly, and that no packet is reported valid when the frame state showed its slot reused (a restart, or
N >= k + 2^F) at any clock from its tag read to the sample after its last data beat.

``dv/formal/mfb_vrb_rd_reuse.sby`` proves the same property with explicit writes on the small build with F = 2. The
harness lets beam 0's frame state move as the write half may move it, lets a write reach any slot whose frame has
been shown by the frame state and has not landed, and lets the memory answer with any timing, data and response. It
asserts that a watched read whose slot was written between its tag read and its last data beat is not reported
valid, and covers a watched packet reported valid and one whose slot was written.

================================================ =========== =====================================================
result                                           figure      measured by
================================================ =========== =====================================================
R beats a clock, large build, 100-clock latency  0.972       ``make test-unit_vrb_rd_large`` (``test_read_rate``)
budget of the specification                      0.90
================================================ =========== =====================================================
