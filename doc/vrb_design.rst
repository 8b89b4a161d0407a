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
``in_beam_closed``         ``VRB_BEAMS*FRAME_W``     newest frame less two, N - 2, kept beside N
``in_beam_span``           ``VRB_BEAMS``             N is at least R + 2, so frame N - 2 can have landed
``in_hdr_fresh``           ``VRB_BEAMS``             the header accepted at the last edge starts this beam afresh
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
is captured at the edge that accepts it, together with the low halves of its frame less one and less two, the enable
and its beam's state (N, the span, the restart count and the live flag), and it is checked against that state in the
next clock. The beam's newest frame, start, restart count and the keep decision register at the edge after that, so a
header accepted at edge E shows on ``in_beam_*`` from edge E + 1, as the reader's recheck expects.

Two headers can arrive in consecutive clocks when a packet is cut short. The later one is captured at the edge at
which the earlier one's check moves the state, so when both name the same beam the capture takes the state that the
check is writing (its frame as N, its span and restart count, and the live flag it sets) instead of the beam's
registers. ``regs_start`` clears every beam's live flag at the edge at which it is high, which is the first edge at
which a header can see the new enable, and the captured live flag is cleared with it.

The check compares the frame k with N in two magnitude comparators and an equality, 60 bits wide in the small build
and 58 in the large, each made of its two halves side by side. Whether k is N + 1 or N - 1 comes from the bits of
k XOR N, with no carry chain. So the check clock holds the comparators and the state update, and the beam
multiplexer sits in the capture clock.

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
that waits only delays a landed frame. A packet can take the register in the clock in which ``m_axi_awready`` accepts
the burst before it, while a tag waits for an empty register. Whether a burst is ready to go is decided without
``m_axi_awready``, which arrives late from the port. The handshake only loads the AW register and moves the write
pointers, and the free entries at the pointers of the order queues, the tag word queue, the two field RAMs and the
ring are written whenever a burst could go. Each offered burst is entered in two order queues: a four-entry W order,
which steers the W channel between the intake's beats and a four-entry queue of tag words, and a B order as deep as
the ring. W beats follow a burst as soon as it is offered on AW, which AXI allows, and the responses are matched
against the B order because one ID keeps them in order.

Every packet takes an entry of a ring of ``VRB_WR_PACKETS`` when its data burst is offered. Two copies of its fields
are written then, one for its tag and one for its retirement. A data OKAY puts the entry on a tag queue, from which the
tag RAM is read one entry ahead of the AW register. A data error or the tag's response ends the entry, and entries
retire in ring order as their ends come in, so an entry that failed early waits for those ahead of it.

The slot address is formed over two clocks from the packet's fields (``mfb_vrb_wr_addr``). In the first, the
frame's low F bits are masked, the beam shifted by F is taken from a small table and ORed in, which gives the ring
position, and the channel is added to the base bits above its alignment. Both are registered. In the second, the
position and the channel sum's carry are added to the base bits above them, and the upper base bits take a
precomputed increment when that add carries. So no adder is wider than the position (27 bits in the large build).
The mask, the beam table and the incremented base are registered from the ring settings, which change only while the
block is drained. The data address of the offered packet is registered once more before its burst, so a packet's AW
request leaves at the earliest in the third clock in which the intake offers it. A tag's address is formed from the
staged fields of the tag RAM in the same way, so a staged tag can take the AW register from the second clock after
its fields are read.

A packet is in flight from its data burst to its tag's response. At 100 clocks of latency that is D beats, 100
clocks, a few clocks to stage and offer the tag, and 100 more, about 210 clocks in the small build and 225 in the
large. One packet arrives every D + 1 clocks at full rate, so the small build needs about 42 entries and the large
about 14. We give the small build 64 and the large 32, powers of two, which keep every ring read inside its array,
and leave room for latencies well above the budget's 100 clocks. ``make test-unit_vrb_wr`` and
``make test-unit_vrb_wr_large`` (``test_full_rate``) saw at most 43 and 14 entries in use at full rate with 100 clocks
of latency, with no packet dropped for room. With the bench's latency raised (``VRB_WR_LATENCY=140 make
sim-unit_vrb_wr.test_full_rate``) the same case ran without a drop at 140 clocks in the small build and 250 in the
large, and dropped packets at 160 and 270.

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
start. A frame lands at the third edge after the response that ends its last packet when the counts decide it
(``test_landed_in_write_order`` measures this), and up to a packet's lifetime later when older frames are in
flight, but never ahead of the definition. Because the definition counts a packet from its acceptance, a fresh
start withdraws the beam's landed frame already in the clock after the edge that accepts its header (through
``in_hdr_fresh``), a clock before the new frame state shows. A beam that is not live has no landed frame.

Timing
~~~~~~

These were the estimates we planned with, from the usual stage delays at the slow corner (a 32-bit add about
1.1 ns). By stage: the header check is a beam multiplexer and 60-bit comparators with the state update; the data
path has no logic between its registers and the RAM; the address clock holds a table multiplexer, a 37-bit add and a
carry select; the retirement forms the newest frame of the entry less two and compares it with the landed frame in
the next clock. ``m_axi_wready`` reaches the FIFO's read enable through a few gates, and ``m_axi_wdata`` is a
two-way multiplexer of registers.

Synthesis built the 60-bit decrements and increments as ripple chains that missed the clock, so they are formed
in halves or kept ready in registers (``in_beam_closed`` for N - 2), and the data address of the offered packet is
registered two clocks before its burst. A second round took the beam multiplexer out of the header check into the
capture clock, split the slot sum over two clocks, took ``m_axi_awready`` off the decision and the queue writes, and
made every beam compare a retiring packet with its own frame state. The retirement's compare with the landed frame
is made in halves for both upper halves the borrow can pick, and the borrow picks the result. The figures and every
cut are in the synthesis document (Ring-buffer controller).

Verification
~~~~~~~~~~~~

The bound checkers (``mfb_vrb_in_checker``, ``mfb_vrb_wr_checker``) check the stream opening, the FIFO places, both
handshakes between the units, AW and W stability, W beats against the bursts offered on AW, tags only for entries
whose data was answered OKAY, the burst shapes, every write inside its beam's ring, and landed frames at least two
behind N and never moving back within a start. ``make formal-mfb_vrb_wr_ring`` proves the ring property of the small
build's writer by k-induction at depth 8, against free packets, free bus responses and any fixed ring settings.
``make formal-mfb_vrb_wr_tag_induct`` proves on the same harness that no tag is offered before its data's OKAY, by
k-induction over 6 steps, on the small build with four packets in flight instead of 64
(``dv/formal/mfb_vrb_wr_build.vh``). With ``LEMMAS`` set the harness also asserts, and so proves, the invariants that
make the property inductive: the ring's pointers and count agree, the data bursts that have had their response form
a prefix of the ring, the bursts in flight are recorded in the order and with the kinds in which their responses
come, the burst offered on AW is the newest of them, and every entry that is queued, staged or offered as a tag burst
had an OKAY, is still in the ring and has not ended, in ring order. The job takes under half a minute. With a data
burst's error response let into the tag queue on a copy of the RTL, the lemmas fail at step 6, and the induction
does not close.

``make formal-mfb_vrb_wr_tag`` checks the same property on the full small build, without the lemmas, to 19 clocks
from reset. The induction with the lemmas over 64 entries had not closed after ten minutes. The bound grows steeply
in time, roughly doubling with every clock: 19 clocks took two and a half minutes on a less loaded machine and seven
and a half (200 seconds of process time) on one loaded about three times over its cores, and 20 clocks took six
minutes on the less loaded one.

``make test-unit_vrb_wr`` runs the two units together against a memory that answers each burst 100 clocks after its
last beat, with injectable errors and stalls. An expectation written from the interface specification follows the
stream as accepted and checks every write's address and data, the order of the tags, the frame state in every clock,
every counter event, that no landed frame is ever ahead of its definition or short of it at rest, and that no packet
is still counted as waiting at rest. Where no error response is injected, it also checks the lateness bound of the
specification's Writes section while a beam waits only for its open frames, allowing one clock for when the bench
samples (a landed frame must show within four edges). The cases are
full rate, error responses, framing faults mixed with disable and re-enable, a held W channel, drawn latencies
with stalls, errors and restarts, a frame whose tag waits while a later header is dropped for room (it must land
with that tag's response and not before), and a reset with packets in the FIFO and writes in flight.

Trigger unit
------------

``mfb_vrb_trig`` takes the trigger stream, queues the triggers and turns the one at the head of the queue into a
start item and one window item per channel. It is three parts: the intake and queue in ``mfb_vrb_trig`` itself, the
reference time in ``mfb_vrb_trig_ref`` and the channel sweep in ``mfb_vrb_trig_sweep``.

Intake and queue
~~~~~~~~~~~~~~~~

The intake keeps one flag, whether word 1 is due, and the word 0 it took. A beat with ``tlast`` when word 0 is due,
a beat without ``tlast`` when word 1 is due, and a word 1 that arrives while the block is disabled or names a beam
outside the build are dropped, each with one pulse on ``trig_cnt_drop``. Every other word 1 writes both words into
the queue and pulses ``trig_cnt_queued``. Both events come one clock after the beat that caused them.

The queue is a ``mfb_ram_1r1w`` of ``VRB_TRIG_DEPTH`` words of 128 bits (flops in both builds). ``tready`` is a flop
set from the queue count that the next clock will see, so it is low in reset and falls in the clock after the push
that fills the queue. While the queue is full no beat is taken at all, word 0 included, and triggers that are
dropped by their second word still wait for room like the others.

A trigger leaves the queue when ``mfb_vrb_trig_ref`` is free, so besides the full queue one trigger can be in the
reference-time unit and two can be swept (see the banks of the channel sweep). With a reader that never takes an
item, the intake takes ``VRB_TRIG_DEPTH + 2`` triggers before ``tready`` falls for good, because the first dump fills
the pipeline and stops before the second bank is taken (``make test-unit_vrb_trig``, ``test_queue_full`` prints the
count).

Reference time
~~~~~~~~~~~~~~

The time of arrival ``toa = word0 * 16 + word1[3:0]`` is 68 bits, and ``t = floor(toa * RATIO / 2^12) + OFFSET``
needs bits 75:12 of the 92-bit product. We multiply 16 bits of toa a clock, lowest first, by RATIO split into its
low 16 and high 8 bits, and register the two partial products. The next clock adds them and the carry of the
previous piece, keeps the low 16 bits of the sum as the next 16 bits of the product and carries the rest. After the
fifth piece the product's bits 75:12 are added to OFFSET, low and high 32 bits in separate clocks.

===== ============ =======================================================================
clock state        work
===== ============ =======================================================================
0     idle         queue read of the head
1     load         trigger words registered, toa loaded into the piece shift register
2-6   multiply     partial products of pieces 0 to 4, the sum of the previous piece, half width
7     finish       sum of piece 4
8     add low      ``t[31:0]`` and its carry, ``low = W/2 + PRE`` and ``high = W/2 + POST``
9     add high     ``t[63:32]``
10    ready        held until the sweep takes it
===== ============ =======================================================================

Half the width is ``floor(RATIO * 2^level / 2^9)``, which equals ``floor(W / 2)`` for
``W = floor(RATIO * 2^level / 2^8)``, so it is a shift. The result waits in the ready state, so the next trigger's
reference time is formed while the previous one is swept. A dump has at least ``VRB_CHANNELS + 1`` items (17 in the
small build) and the reference time takes 10 clocks, so a queued trigger never holds up the sweep.

Channel sweep
~~~~~~~~~~~~~

When the sweep is free and the reference time is ready, the sweep copies the trigger's words, t, the two spans, the
trial and the beam into one of two banks and issues the start item. It then issues channels 0 to ``VRB_CHANNELS - 1``,
one a clock, each with a read of its delay word. An item carries its bank number down the pipeline, and every value of
the bank is taken into a stage register a clock before the stage that uses it (the trial in stage 2, the low half of t
in stage 4, the high half of t with its neighbours and both spans in stage 5). That is safe because a bank is written
only while none of its items is in the pipeline. A bank is pending from the start item until its dump's last item has
been taken by the reader, and a new trigger takes the other bank only when that one is not pending. The next dump can
therefore start in the clock after the last channel of the current one has been issued.

===== ======================================================================================================
stage work
===== ======================================================================================================
1     delay RAM read data (the RAM's own output register)
2     delay word and two copies of the trial registered, one for each partial product
3     ``trial * DELAY[11:0]`` and ``trial * DELAY[23:12]`` (signed) as two registered partial products
4     the 35-bit product from the two partials, bits 34:8 kept, which is the floor toward minus infinity
5     ``tc[31:0] = t[31:0] + offset`` and its carry
6     ``tc[63:32]`` with the sign of the offset, ``first`` and ``last`` low halves with borrow and carry, from the
      spans registered in stage 5
7     ``first`` and ``last`` high halves, clamped at 0 and 2^64 - 1, kept as frame numbers
8     frame difference, low 32 bits and borrow
9     frame difference, high bits tested for zero, low bits against MAXP
out   cut flag and frame count into the output buffer
===== ======================================================================================================

Every stage register moves on one signal, which is high whenever the skid entry of the two-entry output buffer is
free. The reader's ``rd_win_ready`` reaches only the output buffer, and the pipeline stops one clock later, when the
item that was on its way has gone into the skid entry. While the pipeline stands, the delay RAM's read data acts as
the stage 1 register, which is safe because nothing else uses the table during a dump. With ``rd_win_ready`` held
high the sweep gives one item a clock, across dumps as well (``make test-unit_vrb_trig``, ``test_channel_rate``).

The delay table has one port. The register unit reads and writes it through ``regs_delay_*`` only while the block is
idle, and an assertion in the sweep's checker fails if a register access ever meets a sweep read. A read's data is
on ``trig_delay_rdata`` in the clock after ``regs_delay_re``.

``trig_busy`` is the OR of a non-empty queue, a busy reference-time unit and a pending bank. Each hands over to the
next in the same clock, so busy has no gap from the push of a trigger to the reader taking its last item.

Timing
~~~~~~

The stages were laid out against the figures of about 1.1 ns for a 32-bit add and 1.5 ns for a 16x16 multiply at the
slow corner, with 2,604 ps to spend. In synthesis the 16 x 16 partial missed the clock, and the centre's halves did
in some runs, so each piece is multiplied by RATIO's low half as two 8 x 16 partials, and t and its neighbours
are taken from the bank a stage early. A second round took the trial and both spans from their banks a stage early
too, so no bank multiplexer stands in front of an adder or a multiplier, and gave each trial partial product its own
copy of the trial (kept by attribute) to halve the fan-out of the trial's bits (the synthesis document, Ring-buffer
controller).

================================= ===============================================================================
path                              estimate
================================= ===============================================================================
8 x 16 and 16 x 8 partials        one multiply behind a flop, about 1.2 ns
piece sum                         41-bit four-input add, two carry-save levels and a 41-bit carry chain, about 1.5 ns
t halves                          32-bit add each
trial x delay partials            10 x 12 multiply behind a flop, under 1.5 ns
35-bit product                    35-bit add of two registered partials, about 1.2 ns
stages 5 to 9                     one 32-bit add or subtract, or a 28-bit subtract and zero test, per stage
stage 7 clamp                     a 33-bit decrement chain and a 60-bit mux, about 1.3 ns
stall enable                      one flop fanning out to about 700 flop enables and the RAM enable
================================= ===============================================================================

Verification
~~~~~~~~~~~~

``dv/sva/mfb_vrb_trig_checker.sv`` and ``mfb_vrb_trig_sweep_checker.sv`` are bound to the unit in every
simulation. They check every handshake, the queue bounds and ``tready`` against a full queue, the window items (frames
from 1 to MAXP, channels in order from 0, one last item per dump), one start item per queued trigger in queue order,
the delay table port, and progress (the unit takes no more than 32 clocks between items while the reader never holds
ready low for three clocks in a row). The checker also works out t for every start item, and the first frame, frame
count and cut of every channel item, from the registers and its own copy of the delay words written through
``regs_delay_*``, so the block's tests check the window arithmetic as well. A channel whose delay word was never
written is not compared, because the table is not reset.

The unit tests in ``dv/unit/vrb_trig`` run on both builds (``unit_vrb_trig``, ``unit_vrb_trig_large``). They compare
every item with an exact-integer computation of the Windows section written for the testbench, under random registers
and delays, triggers with toa near 0 and 2^64, random backpressure on the reader and gaps on the stream, and they
cover the drops (directed, and random beats with the enable switched between them), a full queue, a reset in
mid-sweep with a trigger in the first clock after it, and the channel rate.

SymbiYosys proves the unit's share of "every accepted trigger gives exactly one dump" on the small build, without a
bound, and the same properties are written as concurrent assertions in the checkers. The reader's ``rd_win_ready`` is
free except that it never stays low for more than two clocks in a row.

======================== ========================================================================================
job                      what it proves
======================== ========================================================================================
``mfb_vrb_trig_order``   every queued trigger gives exactly one start item and no dropped trigger gives one, in
                         queue order for any two queued triggers (tracked by marks in the low bits of word 0), and
                         the unit is idle only when every queued trigger has had its start item and no item is
                         offered (k-induction over 12 steps, with lemmas that place every waiting trigger in the
                         queue, the reference-time unit or the pipeline)
``mfb_vrb_trig_items``   a start item is followed by channels 0 to ``VRB_CHANNELS - 1`` with only the last one
                         marked, no item comes between dumps, the unit is idle only between dumps, and it never
                         stays busy for 32 clocks without an item being taken (``abc pdr``)
``mfb_vrb_trig_cover``   two marked triggers both reach their start items, so the assumptions leave room for the
                         order property (reached at step 42)
======================== ========================================================================================

Each proof was also run against a planted fault on a copy of the RTL, and none passed. A queue whose read pointer
stands still and a sweep that marks the wrong channel last gave counterexamples (``mfb_vrb_trig_order`` and
``mfb_vrb_trig_items``). A sweep that takes a bank still in flight broke the induction of ``mfb_vrb_trig_order``
without a counterexample within its 12 base steps, because the fault needs a whole dump of 17 items before it shows.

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

The specification's wait timing takes its clocks from these depths. The budget's flag registers a clock after the
count reaches the limit and is read by the decision, which gives its ``S + WAIT_LIMIT + 2``. The first stage samples
a frame state that the input unit updates a clock after a header and the writer three clocks after a response, or two
after a header that completes a landing, so a decision at edge t sees headers up to t - 5 for rule 1, and landings
completed by a header up to t - 6 and by a response up to t - 7. A trigger that finds the block idle reaches
its first packet's decision 27 clocks after its second beat, through the trigger queue, the window arithmetic and
the walker. A change of any of these depths must change the specification and ``vrb_corner`` with it.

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

The unit testbench (``dv/unit/vrb_rd``, ``make test-unit_vrb_rd`` and ``make test-unit_vrb_rd_large``) drives window
items and the frame state, answers reads from a memory with 100 clocks of latency, random gaps and injected error
responses, and compares every item with a Python implementation of the four rules. Rules 1 and 2 are checked at the
clocks where the reader could have sampled the state, and the recheck at the exact clock the specification gives.
Directed cases cover expiry at the recheck (including a header that shows exactly at the clock after the last data
beat, and one that shows a clock later and must not count), a restart during a read, a wait that lands, a wait that
runs out, a disable during a wait, a reset in mid-dump, frames whose high half is not zero where N - k borrows (near
frame 2^40 and sample index 2^63), and bases just below 2^64 so that both address adds wrap. Random dumps run with the
frame state moving and with restarts below and above the newest frame. Every case bounds its items and clocks, so a
reader that hangs or repeats items fails it.

The bound checker (``mfb_vrb_rd_checker``) asserts the handshakes, the read burst shapes and their order, the room
in the read buffer, at most ``VRB_RD_PACKETS`` packets in flight, the error count, items that follow the accepted
windows exactly, and that no packet is reported valid when the frame state showed its slot reused (a restart, or
N >= k + 2^F) at any clock from its tag read to the sample after its last data beat.

``dv/formal/mfb_vrb_rd_reuse.sby`` (``make formal-mfb_vrb_rd_reuse``) checks the same property with explicit writes,
on build sizes of its own (two channels, two data beats a packet, two reads ahead) with F = 2. The harness lets beam
0's frame state move as the write half may move it, lets a write reach any slot whose frame the frame state has shown
and which has not landed, and lets the memory answer with any timing, data and response. It asserts that a watched
read whose slot was written between its tag read and its last data beat is expired by its recheck and not reported
valid, and that the watched packet's item is its own. The check is bounded at 20 steps (clocks 0 to 19 after the
reset), and the cover job (``mfb_vrb_rd_reuse_cover.sby``) finds the first watched packet shown at clock 18, a few
clocks after its recheck. So it covers every timing of writes, frame-state changes and responses around the first
reads of a dump, but not long runs with many reads in flight, which the checker's property covers in simulation. The
job takes two to eight minutes, depending on the machine's load (eleven in a run beside the controller's other jobs
on a machine loaded about three times over its cores), and each further clock roughly doubles the solver's
time (21 steps took twelve minutes on a loaded machine). With the recheck's expiry test removed from a copy of the
RTL, the job finds a counterexample.

``dv/formal/mfb_vrb_rd_items.sby`` (``make formal-mfb_vrb_rd_items``) checks the reader's share of "every accepted
trigger gives exactly one dump" on the same sizes, with F = 2. The window items form dumps as the trigger unit sends
them, and everything else is free at every clock: the frame state of both beams, the enable, the wait limit, the dump
unit's ready, and the memory's timing and responses. The harness asserts that a header item is taken only for a
start item taken before it and carries that start's trigger words, that its trailer follows inside the dump and only
once the dump's last channel item was taken, that packet and data items come only inside a dump, that at most one
start item waits for its header, and that ``rd_busy`` is high exactly while a dump is open. To reach further in the
bound, frames stay below 16, wait limits below 8, trigger words differ only in their two low bits, and data beats
read as zero, while tag beats stay free so that packets still come out valid or missing. PDR had not converged after
ten minutes, so the check is bounded at 22 steps (``abc bmc3``, clocks 0 to 21 after the reset). It took six
minutes of wall time on a machine loaded about three times over its cores (73 seconds of process time) and two in a
later run, and each further step roughly doubles it. The cover job
(``mfb_vrb_rd_items_cover``) reaches a second dump's header after a trailer at step 18 and a valid packet's data item
at step 20, so the bound holds a whole dump and the start of the next, but not long runs of dumps, which
the same properties in ``mfb_vrb_rd_checker`` cover in every simulation. With the walker planted on a copy of the
RTL to send a trailer after every channel, the harness gave a counterexample at step 12, and the checker's new
assertions failed ``unit_vrb_rd.test_valid_packets`` on the same copy.

================================================ =========== =====================================================
result                                           figure      measured by
================================================ =========== =====================================================
R beats a clock, large build, 100-clock latency  0.972       ``make test-unit_vrb_rd_large`` (``test_read_rate``)
budget of the specification                      0.90
================================================ =========== =====================================================

Dump unit
---------

``mfb_vrb_dump`` turns every item from the reader into one beat of the dump stream, except a start item, which gives
the two header beats and is only taken with the second of them. ``dump_item_ready`` therefore depends on the item's
kind. Header 0 is the trigger words as they came, and header 1 carries the sequence number and t. A packet item gives
the packet beat, and the unit adds one to the tally of the item's state. A data item is passed as it is. The end item
gives the trailer with the five tallies, the cut flag and the sequence number, and then clears the tallies and steps
the sequence number, which starts from 0 after reset and wraps at 2^32.

Beats go into a two-entry output buffer whose skid entry, a flop, decides whether an item can be taken, so
``m_axis_dump_tready`` reaches only the buffer and the stream runs at one beat a clock when it is free
(``make test-unit_vrb_dump``, ``test_beat_rate``).

The counter events are set from the beats as the stream accepts them, one clock later: a packet beat pulses
``dump_cnt_state_valid`` with its state, and the trailer pulses ``dump_cnt_dump`` and, when cut, ``dump_cnt_cut``.
``dump_busy`` is high from the first header beat until the trailer's event has been given, including the clock in
which that event is still on its way to the registers. A new dump can start while the previous trailer still waits in
the output buffer, so the unit counts the open dumps, up to two.

Timing
~~~~~~

The widest logic is the 32-bit increment of the sequence number and the 16-bit increments of the tallies, one per
stage, and ``m_axis_dump_tready`` reaches only the output buffer. The unit has not been synthesized.

Verification
~~~~~~~~~~~~

``dv/sva/mfb_vrb_dump_checker.sv`` is bound to the unit in every simulation. It checks every handshake, the order
of the beats in every dump, with exactly D data beats after each valid packet beat, the trailer's tallies and
sequence number, one header pair per start item and one trailer per end item, and progress (an offered item is taken
within 8 clocks while the stream never holds ready low for three clocks in a row). The unit tests ``unit_vrb_dump``
and ``unit_vrb_dump_large`` feed random dumps and compare every beat and counter event. The sequence number's wrap
is tested by setting the count to 2^32 - 2 while idle, because four billion dumps are out of reach.

SymbiYosys proves the formatting on the small build, with the stream's ``tready`` free except that it never stays low
for more than two clocks in a row.

======================== ========================================================================================
job                      what it proves
======================== ========================================================================================
``mfb_vrb_dump_frame``   for any well-formed item sequence, every dump on the stream is header, header, packets
                         each followed by D data beats when valid, and a trailer with ``tlast``, with one header
                         pair per start item and one trailer per end item, and an offered item is taken within 8
                         clocks (``abc pdr``)
``mfb_vrb_dump_cover``   a dump with data beats reaches its trailer
======================== ========================================================================================

The proof was also run against a formatter that takes the start item with the first header beat, planted on a copy of
the RTL, and ``mfb_vrb_dump_frame`` gave a counterexample.

Registers
---------

``mfb_vrb_regs`` is the AXI4-Lite slave, and it also owns the counters and the interrupt. The address and data channels
are taken independently and held until both have arrived. A write is decided and committed at the clock edge at which
the later of the two is accepted, and ``bvalid`` rises at that edge. Neither channel is taken while a response waits,
so a write never completes between handshakes. We commit at the accepting edge rather than a clock later because a
trigger accepted at the same edge must see the new window registers, and the trigger unit reads them from the next
clock on.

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
seen high in the same clock.

Timing
~~~~~~

The write check and commit are one level of address decode, two small range compares and the register enables, all
from the bus inputs, which must fit in the two thirds of the clock that the port constraints leave. Every register
merges the strobed bytes with its own value, so the 32-way read multiplexer is not on that path. It was at first,
and the timer gave the path from ``s_axil_awaddr`` only 104 ps in the small build. A read is a 32-way multiplexer
after a register, and each counter a 32-bit increment with saturation. The figures are in the synthesis document
(Ring-buffer controller).

Verification
~~~~~~~~~~~~

The register file's checker (``mfb_vrb_regs_checker``) watches both bus handshakes, every refusal rule against the
state before the accepting edge, the read latency, the delay table port, the interrupt bits against their events and
every counter's next value against its events. ``make test-unit_vrb_regs`` and ``make test-unit_vrb_regs_large`` compare every access with the
specification's register rules: reset values and build words, the drained and idle rules under every busy input, the
delay table with its stepping and whole-word rule, the counter events and the interrupt bits, random accesses, write
channels that arrive apart with a held response, and a reset with accesses in flight. Saturation is never reached in
simulation, so ``make formal-mfb_vrb_regs_count`` checks every counter over one clock from a free start state, which
covers every value it can hold: the new value is the old one plus the counter's events, held at the top, or zero
after a clear.

Top level
---------

``mfb_vrb`` holds no logic of its own. It passes ``rst_n`` through the reset synchronizer, so every unit leaves reset
at the second edge after ``rst_n`` rises, and it connects the units by name with the signals of the tables above.
The AXI master's ID width is the parameter ``AXI_ID_W``, and the writer and the reader drive their IDs to zero.

Verification
~~~~~~~~~~~~

A port checker (``mfb_vrb_checker``) is bound to the top in every simulation of the controller. It checks that no
port offers or takes a transfer at the first two edges after reset, that the voltage stream and the memory responses
never wait from the fifth edge on, that stream and AXI offers hold until taken, and the burst shape (one ID of zero,
16-byte INCR beats with every strobe, never across a 4 KB page). ``make test-vrb_top_smoke`` and
``make test-vrb_top_smoke_large`` read the build words and the reset status, check the reset release at every port,
and enable and disable the block with no traffic. The controller's top-level tests are in ``dv/vrb/tb``.
