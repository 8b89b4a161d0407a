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
