Voltage ring-buffer controller design
====================================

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
``regs_start``             1                         one-clock pulse when the enable is set
``regs_epoch``             16                        ``EPOCH``
``regs_f``                 5                         ``F``
``regs_data_base``         64                        ``DATA_BASE``, bits below P zero
``regs_tag_base``          64                        ``TAG_BASE``, bits 3:0 zero
``regs_ratio``             24                        ``RATIO``
``regs_offset``            64                        ``OFFSET``
``regs_pre``, ``regs_post`` 32 each                  ``PRE``, ``POST``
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
reference-time unit and two can be swept (see banks below). With a reader that never takes an item, the intake
therefore takes ``VRB_TRIG_DEPTH + 2`` triggers before ``tready`` falls for good, because the first dump fills the
pipeline before it stops.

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
trial and the beam into one of two banks and issues the start item. It then issues channels 0 to
``VRB_CHANNELS - 1``, one a clock, each with a read of its delay word. An item carries its bank number down the
pipeline and reads the bank's values where it needs them. A bank is pending from the start item until its dump's
last item has been taken by the reader, and a new trigger takes the other bank only when that one is not pending.
The next dump can therefore start in the clock after the last channel of the current one has been issued.

===== ======================================================================================================
stage work
===== ======================================================================================================
1     delay RAM read data (the RAM's own output register)
2     delay word registered
3     ``trial * DELAY[11:0]`` and ``trial * DELAY[23:12]`` (signed) as two registered partial products
4     the 35-bit product from the two partials, bits 34:8 kept, which is the floor toward minus infinity
5     ``tc[31:0] = t[31:0] + offset`` and its carry
6     ``tc[63:32]`` with the sign of the offset, ``first`` and ``last`` low halves with borrow and carry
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
slow corner, with 2,604 ps to spend. This has not been checked by a synthesis run of the unit yet.

================================= ===============================================================================
path                              estimate
================================= ===============================================================================
16 x 16 and 16 x 8 partials       one multiply behind a flop, about 1.5 ns
piece sum                         41-bit three-input add, a carry-save level and a 41-bit carry chain, about 1.4 ns
t halves                          32-bit add each
trial x delay partials            10 x 12 multiply, a bank mux in front, under 1.5 ns
35-bit product                    35-bit add of two registered partials, about 1.2 ns
stages 5 to 9                     one 32-bit add or subtract, or a 28-bit subtract and zero test, per stage
stage 7 clamp                     a 33-bit decrement chain and a 60-bit mux, about 1.3 ns
stall enable                      one flop fanning out to about 700 flop enables and the RAM enable
================================= ===============================================================================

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

Verification
------------

``dv/sva/mfb_vrb_trig_checker.sv``, ``mfb_vrb_trig_sweep_checker.sv`` and ``mfb_vrb_dump_checker.sv`` are bound to
the two units in every simulation. They check every handshake, the queue bounds and ``tready`` against a full queue,
the window items (frames from 1 to MAXP, channels in order from 0, one last item per dump), one start item per queued
trigger in queue order, the delay table port, and the order of the beats in every dump with exactly D data beats
after each valid packet beat and the trailer's tallies.

The unit tests in ``dv/unit/vrb_trig`` run on both builds (``unit_vrb_trig``, ``unit_vrb_trig_large``,
``unit_vrb_dump``, ``unit_vrb_dump_large``). The trigger tests compare every item with an exact-integer computation
of the Windows section written for the testbench, under random registers and delays, triggers with toa near 0 and
2^64, random backpressure on the reader and gaps on the stream, and they cover the drops, a full queue, a reset in
mid-sweep with a trigger in the first clock after it, and the channel rate. The dump tests feed random dumps and
compare every beat and counter event.

SymbiYosys proves the unit's share of "every accepted trigger gives exactly one dump" on the small build, without a
bound, and the same properties are written as concurrent assertions in the checkers. The reader's ``rd_win_ready``
and the stream's ``tready`` are free except that neither stays low for more than two clocks in a row.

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
``mfb_vrb_dump_frame``   for any well-formed item sequence, every dump on the stream is header, header, packets
                         each followed by D data beats when valid, and a trailer with ``tlast``, with one header
                         pair per start item and one trailer per end item, and an offered item is taken within 8
                         clocks (``abc pdr``)
``mfb_vrb_dump_cover``   a dump with data beats reaches its trailer
======================== ========================================================================================

Each proof was also run against a planted fault on a copy of the RTL, and none passed. A queue whose read pointer
stands still, a sweep that marks the wrong channel last and a formatter that takes the start item with the first
header beat gave counterexamples (``mfb_vrb_trig_order``, ``mfb_vrb_trig_items`` and ``mfb_vrb_dump_frame``). A sweep
that takes a bank still in flight broke the induction of ``mfb_vrb_trig_order`` without a counterexample within its
12 base steps, because the fault needs a whole dump of 17 items before it shows.
