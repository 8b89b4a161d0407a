Voltage ring-buffer controller interface specification
======================================================

The voltage ring-buffer controller (``mfb_vrb``) keeps the most recent voltages of every beam and channel in a ring
in external memory, and dumps the stretch of voltages around a dispersed pulse when the matched-filter bank sends a
trigger for it. Voltage packets arrive on a 128-bit stream and are written to the ring. Triggers arrive on the bank's
own 64-bit trigger stream. Each trigger becomes one dump on a 128-bit output stream, which visits every channel in
turn and gives, for every packet of the channel's window, either its voltages or the reason why they are not there.
This document gives everything that can be seen at the ports and registers, so that a model built from it alone
reproduces every dump beat, memory write and counter.

The controller runs on the clock and reset of the matched-filter bank and ships in the same two builds.

=================================================== ========== ========
size                                                large      small
=================================================== ========== ========
beams (``VRB_BEAMS``)                               8          2
channels (``VRB_CHANNELS``)                         1,024      16
voltage samples per packet (S)                      64         16
data beats per packet (D)                           16         4
trigger queue                                       16         4
most packets per channel in one dump (``MAXP``)     32         8
packets read ahead                                  8          4
=================================================== ========== ========

A voltage sample is 4 bytes, so a packet holds ``P = 4 S`` bytes (256 and 64) in D beats of 16 bytes. The controller
never looks inside a voltage sample.

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is active low and asynchronous, and it is also the ARESETn of all
four bus interfaces.

=================== ========= ==============================================================================
port group          direction description
=================== ========= ==============================================================================
``clk``             in        the single clock (384 MHz target)
``rst_n``           in        active-low asynchronous reset
``s_axis_volt_*``   in        voltage packets: ``tdata[127:0]``, ``tuser`` (1 bit, header), ``tvalid``,
                              ``tready``
``s_axis_trig_*``   in        triggers: ``tdata[63:0]``, ``tlast``, ``tvalid``, ``tready``
``m_axis_dump_*``   out       dumps: ``tdata[127:0]``, ``tuser[1:0]`` (beat kind), ``tlast``, ``tvalid``,
                              ``tready``
``m_axi_*``         out       AXI4 master, 128-bit data, 64-bit address, all five channels, ID width
                              ``AXI_ID_W`` (parameter, default 4)
``s_axil_*``        in        AXI4-Lite slave, 12-bit address, 32-bit data
``irq``             out       level interrupt, high while any enabled status bit is set
=================== ========= ==============================================================================

The AXI master uses INCR bursts of 16-byte beats (``arsize``/``awsize`` = 4) with all byte strobes set and one ID value
(zero). Every burst lies inside one aligned packet or tag, so none crosses a 4 KB boundary. ``bready`` and ``rready``
are high from the fifth edge after reset (see Reset), because the writer and the reader reserve room before they issue a
request. The cache, protection, QoS and lock signals are not present and should be tied to their defaults by the
integrator.

Reset
~~~~~

While ``rst_n`` is low and at the first two rising clock edges after it rises, every ``ready`` and ``valid`` output is
low, so no port accepts a transfer and no AXI request is issued. The ports that never wait (``s_axis_volt_tready``,
``m_axi_bready`` and ``m_axi_rready``) are high at every edge from the fifth on. Reset returns every register to its
reset value, clears every counter, the trigger queue, the packet FIFO and the state of every beam, and abandons any
transaction in flight. The contents of the delay table are not reset and must be written before the first dump. Because
``rst_n`` is the ARESETn of the buses, the interconnect and the memory behind the master must be reset with the block.
There is only one clock domain, so there is no partial reset. After reset the block is disabled.

Voltage stream
--------------

A packet is one header beat, marked by ``tuser``, followed by D data beats of the same beam and channel. Data beat n
holds voltage samples ``4n`` to ``4n + 3`` of the packet, sample ``4n`` in ``tdata[31:0]``.

=========== ==================================================================================
bits        header beat field
=========== ==================================================================================
63:0        index of the packet's first voltage sample, a multiple of S
79:64       channel
87:80       beam
88          restart: the source restarted its sample count with this packet
127:89      ignored
=========== ==================================================================================

Frame k of a beam is its voltage samples ``k S`` to ``k S + S - 1`` in every channel, so the packet with index i
belongs to frame ``k = i / S``. A frame is made of one packet per channel, and the channels of a frame may arrive in
any order. ``tready`` is high at every edge from the fifth after reset (see Reset), because live voltages cannot
wait, and every decision below is made without stalling the stream.

Framing
~~~~~~~

A header beat always ends the current packet and starts a new one. Every case below drops a packet whole, so a
packet that is not complete and well formed never reaches memory.

* A header beat whose beam is ``VRB_BEAMS`` or more, whose channel is ``VRB_CHANNELS`` or more, or whose index is not
  a multiple of S starts a packet that is dropped with its D data beats and counted once in ``CNT_FRAMING``, whether
  or not the block is enabled. It is counted in no other counter and changes no frame state. Data beats after its D
  data beats are a stray run, as after a complete packet.
* A header beat that arrives before the current packet has all D data beats ends that packet short. The short packet
  is dropped and counted once in ``CNT_FRAMING``, whatever was decided at its header (dropped while disabled, late,
  dropped for room, or kept). A malformed packet that is also short is counted once.
* Data beats that follow a complete packet, or that arrive after reset before any header, are discarded, and each run
  of them up to the next header is counted once in ``CNT_FRAMING``. The complete packet before them is kept.

A packet is complete when its D-th data beat is accepted, so it does not wait for the next header.

Frames and restarts
~~~~~~~~~~~~~~~~~~~

Each beam keeps its newest frame N, the frame ``R`` at which it last started afresh, and a restart count. The two
newest frames, N and N - 1, are open, and a channel of frame N - 1 may still arrive after the first packet of frame N.
A well-formed header of beam b for frame k is taken in this order, against the beam's state as it was left by the
headers accepted before it:

1. While the block is disabled, the packet is dropped and counted in ``CNT_PKT_IDLE``. Nothing else happens.
2. If the beam has had no packet since the block was enabled, or the header has the restart flag, the beam starts
   afresh: ``N = R = k``. The restart flag also adds one to the beam's restart count (modulo 256). The first packet
   after enable leaves the count at 0, unless it carries the restart flag.
3. Otherwise, a packet with ``k < N - 1`` is late. It is dropped, counted in ``CNT_PKT_LATE``, and changes nothing.
4. Otherwise, ``k > N`` makes k the newest frame, and ``k > N + 1`` also counts one gap in ``CNT_PKT_GAP``.
5. The packet then needs room in the packet FIFO for all of it (two packets). If there is none, it is dropped and
   counted in ``CNT_PKT_ROOM``, and ``IRQ_STATUS.drop`` is raised. The frame state of step 2 or 4 stands all the same.
   A packet holds its place from the edge at which its header is accepted up to the edge at which W accepts its
   last data beat but one (beat D - 2, counting from 0), because the FIFO reads the last beat out at that edge. A
   packet dropped short holds its place up to the header that ends it. A header accepted at edge A finds room when
   fewer than two packets accepted before it still hold a place after edge A. So a place given up at edge A is
   free for it, and the packet that this header ends short does not count. With W stalled, two packets are held and
   the third is dropped. For example, in the small build (D = 4), when W then takes the first packet's data beats at
   edges E to E + 3, a header accepted at E + 2 finds room and one accepted at E + 1 is dropped.

A source sets the restart flag on the first packet after it restarts its count, and on no other, because every
packet with the flag starts the beam afresh. A packet whose frame state was updated and which is then dropped short
leaves the state as it was updated.

Ring layout
-----------

Each beam owns a ring of ``2^F`` frames, with F from the ``F`` register (2 to 24). The packet of beam b, channel c
and frame k lives in slot

``slot = (b * 2^F + (k mod 2^F)) * VRB_CHANNELS + c``

with its data at ``DATA_BASE + slot * P`` and its 16-byte tag at ``TAG_BASE + slot * 16``. ``DATA_BASE`` is aligned
to P and ``TAG_BASE`` to 16 bytes by their registers, and all address arithmetic is modulo 2^64.

=========== ==================================================================================
bits        tag field
=========== ==================================================================================
63:0        index of the packet's first voltage sample
79:64       channel
87:80       beam
103:88      epoch (``EPOCH`` when the block was enabled)
111:104     restart count of the beam when the packet's header was accepted
127:112     0x5654
=========== ==================================================================================

The epoch and the restart count form the tag's generation. Software gives every enable a new epoch, so a tag written
before a reset, a disable or a restart never matches a later read. A generation repeats after 256 restarts of a beam
within one enable, which software must avoid.

Writes
~~~~~~

Packets are written in the order in which they became complete. The writer sends a packet's data as one burst of D
beats and, after that burst's OKAY response, its tag as a one-beat burst. A data burst that gets an error response
(SLVERR or DECERR, handled alike) leaves the tag unwritten, so the slot keeps its old tag and reads back as missing.
Every error response, of data or tag, is counted in ``CNT_WR_ERR`` and raises ``IRQ_STATUS.error``. A packet is
counted in ``CNT_PKT`` when its tag gets an OKAY response. The writer keeps enough bursts in flight to accept a
packet on every ``D + 1`` input beats with 100 cycles of write-response latency, and it never waits on the reader.

A source must not send a packet for the same beam, channel and frame twice in one generation. If it does, the second
packet is written over the first, and when its data burst fails after some beats have landed, the slot keeps the
first packet's matching tag over mixed data and can read back valid.

A packet's writes end with the response of its tag write, or of its data burst when that was an error. Frame k of
beam b has landed when two things hold: a header of beam b for frame ``k + 2`` or above has been accepted since the
beam last started afresh (so k is older than both open frames), and every packet of beam b with a frame of at most k
that was accepted has had its writes end or has been dropped. Write responses come back in order, so the controller
keeps a landed frame per beam and this is a pointer test, not a search.

The controller can see a frame land later than this definition, but never earlier. While only packets of the two
open frames are in flight, it sees frame k land at the third clock edge after the response that completes the
definition, or at the second edge after the header that completes it. While packets of older frames are still in
flight, as with few channels at full rate, it can see it land
later, but no later than the third edge after the writes end of the first packet of the beam that is written after
a header for frame ``k + 2`` or above was accepted. When the response that ends a packet is a data burst's error,
which can come before the tag responses of earlier packets, these bounds count from the later of that response and
the end of the writes of every packet accepted before it.

Triggers
--------

A trigger is two beats, exactly as the matched-filter bank sends them: word 0 and then word 1 with ``tlast``.

====== ======= ==================================================================================
word   bits    field
====== ======= ==================================================================================
0      63:0    time of arrival, integer raw samples
1      3:0     time of arrival, sixteenths of a raw sample
1      26:24   level
1      49:40   DM trial
1      52:50   beam
====== ======= ==================================================================================

The other bits of word 1 are carried into the dump header unchanged. ``toa`` below is the 68-bit time of arrival
``word0 * 16 + word1[3:0]``.

A beat with ``tlast`` where a word 0 is expected is dropped alone, and a word 0 followed by a beat without ``tlast``
drops that pair. A trigger whose word 1 is accepted while the block is disabled, or whose beam is ``VRB_BEAMS`` or
more, is dropped too. Every drop counts one in ``CNT_TRIG_DROP`` and raises ``IRQ_STATUS.drop``. Every other trigger
enters the queue and is counted in ``CNT_TRIG``. ``tready`` is low while the queue is full, so
triggers are never dropped for room here and the bank's own trigger FIFO drops and counts when dumps fall behind.
Dumps run one at a time, in trigger order.

Windows
-------

When a dump starts, it reads ``RATIO``, ``OFFSET``, ``PRE``, ``POST`` and ``WAIT_LIMIT``, and it reads the delay table
one channel at a time. Writes to all of them are refused unless the block is idle, so a dump never sees them change.

* The reference voltage sample is ``t = floor(toa * RATIO / 2^12) + OFFSET``, modulo 2^64. RATIO is the number of
  voltage samples per raw search sample, unsigned with 8 fraction bits, and toa has 4 fraction bits.
* Channel c is centred at ``tc = t + floor(trial * DELAY[c] / 2^8)``, modulo 2^64, where ``DELAY[c]`` is a signed
  24-bit word with 8 fraction bits and the floor rounds toward minus infinity.
* The pulse's width at its level is ``W = floor(RATIO * 2^level / 2^8)`` voltage samples.
* The channel's window runs from ``first = tc - floor(W / 2) - PRE`` to ``last = tc + floor(W / 2) + POST``, both
  included. Here tc is taken as unsigned. When the subtraction would go below zero, first is 0, and when the addition
  would pass 2^64 - 1, last is 2^64 - 1.
* The channel's frames are ``floor(first / S)`` to ``floor(last / S)``. When there are more than ``MAXP`` of them, the
  range is cut to its first ``MAXP`` frames and the dump is flagged cut.

For example, in the small build with RATIO = 2.0 (0x200), OFFSET = 0, PRE = POST = 8 and a level-3 trigger at
toa = 1,000.5 raw samples in trial 0, t = 2,001 and W = 16, so every channel's window is samples 1,985 to 2,017,
frames 124 to 126.

Dumps
-----

A dump visits the channels in ascending order and each channel's frames in ascending order, and every packet it
visits ends in exactly one of five states. The rules below make a valid packet hold exactly the voltages of its
frame, in the generation in which the frame was written.

1. Frame k of beam b is expired when ``k < R`` or ``N - k > 2^F - 1``, because the ring no longer holds it. The dump
   moves on without reading it. The difference is taken in integers, so a frame above N is never expired, and no
   frame of a beam that has had no packet since enable is expired.
2. A frame that is not expired and has not landed is waited for. The wait ends when the frame lands, when the block is
   disabled, or when the dump's wait limit runs out. The limit counts ``WAIT_LIMIT`` clocks from the start of the
   dump's first wait, and once it has run out, no other packet of the dump waits. A wait that ends without the frame
   landing gives not written, and the dump moves on. A beam that has had no packet since enable has no landed frame.
   The clocks of the tests are given below (Wait timing).
3. Otherwise the reader issues the tag read (one beat) and the data read (D beats), in that order. When the last
   beat of the data read has been accepted, it tests rule 1 again and compares the beam's restart count with its
   value at issue. A frame that is now expired, or whose beam has restarted, is expired.
4. Otherwise the packet is a read error when either read got an error response, missing when its tag differs from
   the expected one in any field (index, channel, beam, epoch, restart count or the constant), and valid when it
   matches.

The test of rule 3 uses the frame state left by every header beat accepted before the clock edge at which the last
data beat is accepted, and by none accepted at that edge or later. The writer moves a beam's newest frame when it
accepts the header, long before it issues a write to the slot that the packet reuses, so a read that passes the test
was not overwritten while it was in flight. Rule 1 at issue only saves a read that would fail rule 3.

Issue is the reader's decision to read the frame, which it takes from the frame state and restart count that it sees
then. The decision comes before the tag read's ``arvalid`` rises, and the address may then wait any time for
``arready``. A restart accepted after the decision gives expired. The decision cannot be seen at the ports, so a
restart accepted shortly before the tag read's ``arvalid`` rises gives either expired or the state that the rules give
with the new frame state, and never valid.

Wait timing
~~~~~~~~~~~

A packet that waits is tested every third clock until it is decided. A test at edge t applies rule 1 with the headers
accepted up to edge t - 5. It sees a frame landed when the header that completes the landing was accepted at edge
t - 6 or earlier, or the response that completes it at edge t - 7 or earlier, while only packets of the two open frames
are in flight (see Writes). Both builds have these clocks. It sees the enable as it is before edge t.
Let S be the edge of the dump's first test that found a packet waiting.
The limit has run out for every test of the dump at edge ``S + WAIT_LIMIT + 2`` or later. A test that finds the frame
landed issues the read, even when the limit has run out at that test. A test that finds it not landed gives not
written when the limit has run out or the block is disabled, and otherwise the packet waits for the next test.

When a trigger's second beat is accepted at edge A while the block is idle, the reader tests the dump's first packet
first at edge A + 27, in both builds, so S = A + 27 when that packet waits. The first test of any other packet comes
a few clocks after the packet before it is decided and is not given here, so such a wait ends up to 12 clocks after
the frame is seen to land or after the limit runs out.

For example, take a dump from idle with A = 0 and ``WAIT_LIMIT`` = 32, whose first packet's frame lands with a tag
response at edge 55. The packet is tested at edges 27, 30 and so on, and the limit has run out from edge 61 on. The
test at edge 60 sees responses up to edge 53, so the frame has not landed for it, and the limit has not run out, so
the packet waits. The test at edge 63 sees responses up to edge 56, so the packet is read. With ``WAIT_LIMIT`` = 31
the limit has run out from edge 60 on, and the test at edge 60 gives not written. Had the packet ended its writes
before, so that the header of frame k + 2 completes the landing, the test at edge 60 would see a header accepted at
edge 54 but not one accepted at edge 55, so with ``WAIT_LIMIT`` = 31 the first is read and the second gives not
written.

Reads in flight
~~~~~~~~~~~~~~~

The reader keeps up to the build's packets read ahead in flight, in visiting order, and issues a read only when its
buffer has room for the whole packet, so the R channel is never stalled. A dump stream that is held back only slows
the reads. Frames can then expire before they are read, which their states report. Nothing else in the controller
waits on the dump stream.

Dump stream
~~~~~~~~~~~

Each dump is two header beats, then for every visited packet a packet beat followed by its D data beats when the
packet is valid, and finally a trailer beat with ``tlast``. ``tuser`` gives every beat's kind.

========= ===== ===================================================================================
beat      tuser content
========= ===== ===================================================================================
header 0  1     ``[63:0]`` trigger word 0, ``[127:64]`` trigger word 1
header 1  1     ``[31:0]`` dump sequence number, ``[127:64]`` reference voltage sample t
packet    2     ``[63:0]`` index of the packet's first voltage sample (frame times S), ``[79:64]`` channel,
                ``[87:80]`` beam, ``[90:88]`` state
data      0     the packet's data beat as read from memory
trailer   3     ``[15:0]`` valid, ``[31:16]`` expired, ``[47:32]`` missing, ``[63:48]`` not written, ``[79:64]``
                read error (packets of this dump in each state), ``[80]`` cut, ``[127:96]`` dump sequence number
========= ===== ===================================================================================

The states are 0 valid, 1 expired, 2 missing, 3 not written and 4 read error. Fields that are not listed are zero.
The dump sequence number counts dumps from 0 after reset and wraps at 2^32. A packet is counted in the counter of its
state when its packet beat is accepted. When the trailer is accepted, the dump is counted in ``CNT_DUMP`` (and in
``CNT_CUT`` when cut) and ``IRQ_STATUS.dump`` is raised. A read burst with an error response on any beat counts one in ``CNT_RD_ERR`` and raises
``IRQ_STATUS.error``.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses, and address bits 1:0 are ignored. Writes with partial strobes
update only the strobed bytes. Bits outside a register's fields are ignored on write and read as zero. A read or write of an unmapped address, and a write to a read-only register, returns
SLVERR and changes nothing (reads return zero). A write refused by its rule below returns SLVERR and changes nothing.
Reads have no side effects. The write and read channels are independent, and the order between a read and a write in
the same clock is free. A write is checked against the state at the clock edge at which it is accepted, and it takes
effect at the edge at which its response is first offered.

The block is idle when no trigger is queued and no dump is in progress. A dump stays in progress up to and
including the edge after the one that accepts its trailer. So when the last trailer is accepted at edge T, a write
that needs idle is refused at T and at T + 1, and from T + 2 on it sees the block idle unless a trigger has been
queued since. The block is drained when it is disabled, idle, holds no packet and has no write in flight.

========= ==================== ====== ============ =======================================================================
address   name                 access reset        fields
========= ==================== ====== ============ =======================================================================
0x000     ``ID``               RO     build        ``[31:16]`` 0x5652, ``[15:8]`` 1 for the large build, ``[7:0]`` 1
0x004     ``SIZE0``            RO     build        ``[7:0]`` beams, ``[23:8]`` channels, ``[31:24]`` S
0x008     ``SIZE1``            RO     build        ``[7:0]`` trigger queue, ``[15:8]`` MAXP, ``[23:16]`` packets read
                                                   ahead, ``[31:24]`` D
0x010     ``CTRL``             RW     0            ``[0]`` enable; ``[4]`` write 1 to clear every counter (reads 0)
0x014     ``STATUS``           RO     0x3          ``[0]`` idle, ``[1]`` drained, ``[2]`` dump in progress, ``[3]``
                                                   enabled, ``[4]`` waiting for a frame
0x018     ``EPOCH``            RW     0            ``[15:0]`` epoch; writable only while drained
0x01C     ``F``                RW     2            ``[4:0]`` log2 of the frames per beam, 2 to 24 (others refused);
                                                   writable only while drained
0x020     ``DATA_BASE_LO``     RW     0            bits 31:0 of the data base, the bits below P read as zero; writable
                                                   only while drained
0x024     ``DATA_BASE_HI``     RW     0            bits 63:32 of the data base; writable only while drained
0x028     ``TAG_BASE_LO``      RW     0            ``[31:4]`` bits 31:4 of the tag base; writable only while drained
0x02C     ``TAG_BASE_HI``      RW     0            bits 63:32 of the tag base; writable only while drained
0x030     ``RATIO``            RW     0x100        ``[23:0]`` voltage samples per raw sample, unsigned Q8; writable
                                                   only while idle
0x034     ``OFFSET_LO``        RW     0            bits 31:0 of OFFSET, signed; writable only while idle
0x038     ``OFFSET_HI``        RW     0            bits 63:32 of OFFSET; writable only while idle
0x03C     ``PRE``              RW     0            ``[31:0]`` voltage samples before the pulse; writable only while idle
0x040     ``POST``             RW     0            ``[31:0]`` voltage samples after the pulse; writable only while idle
0x044     ``WAIT_LIMIT``       RW     0x10000      ``[31:0]`` clocks a dump may wait for frames; writable only while
                                                   idle
0x048     ``DELAY_INDEX``      RW     0            ``[15:0]`` channel of the delay table port, below ``VRB_CHANNELS``
                                                   (others refused); writable only while idle
0x04C     ``DELAY_DATA``       RW     none         ``[23:0]`` ``DELAY[DELAY_INDEX]``, signed Q8 (reads sign-extended);
                                                   a write also steps ``DELAY_INDEX`` by one, wrapping to 0;
                                                   readable and writable only while idle
0x050     ``IRQ_ENABLE``       RW     0            one bit per status bit
0x054     ``IRQ_STATUS``       W1C    0            ``[0]`` dump done, ``[1]`` drop, ``[2]`` error
0x100     ``CNT_PKT``          RO     0            packets written (tag write OKAY)
0x104     ``CNT_PKT_ROOM``     RO     0            packets dropped for room in the packet FIFO
0x108     ``CNT_PKT_LATE``     RO     0            late packets
0x10C     ``CNT_PKT_GAP``      RO     0            packets that opened a frame more than one above the newest
0x110     ``CNT_FRAMING``      RO     0            framing errors
0x114     ``CNT_PKT_IDLE``     RO     0            packets dropped while disabled
0x118     ``CNT_TRIG``         RO     0            triggers queued
0x11C     ``CNT_TRIG_DROP``    RO     0            triggers dropped
0x120     ``CNT_DUMP``         RO     0            dumps sent
0x124     ``CNT_VALID``        RO     0            packets dumped valid
0x128     ``CNT_EXPIRED``      RO     0            packets dumped expired
0x12C     ``CNT_MISSING``      RO     0            packets dumped missing
0x130     ``CNT_UNWRITTEN``    RO     0            packets dumped not written
0x134     ``CNT_READ_ERROR``   RO     0            packets dumped with a read error
0x138     ``CNT_WR_ERR``       RO     0            write error responses
0x13C     ``CNT_RD_ERR``       RO     0            read bursts with an error response
0x140     ``CNT_CUT``          RO     0            dumps with a cut window
========= ==================== ====== ============ =======================================================================

Counters are 32 bits and saturate. A counter event in the same clock as a write of ``CTRL[4]`` is lost, because the
clear wins. A read of ``DELAY_DATA`` that is refused returns SLVERR and zero. The delay table has no byte mask, so a
write to ``DELAY_DATA`` must strobe bytes 0 to 2, and one that does not is refused.

``STATUS.dump`` is set from shortly after a trigger leaves the queue until the trailer of its dump is accepted, and
``STATUS.waiting`` while that dump waits for a frame to land. Neither has an exact timing that software can rely on.

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. An event in the same clock as the clearing write
leaves the bit set. ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``.

Control
~~~~~~~

Setting ``CTRL.enable`` while the block is drained starts it with the epoch in ``EPOCH``. Every beam then has no
state, so its first packet starts it afresh. A write that sets the enable while the block is disabled but not drained
is refused, so software waits for drained before it enables the block again. A write that leaves the enable set
while enabled changes nothing but the counter clear.

Clearing the enable stops the intake at once. Packets whose header is accepted from then on and triggers whose
second beat is accepted from then on are dropped and counted. A packet whose header was accepted before keeps its
place. The queued triggers and the dump in progress run to their end, with every wait ending at once as not written.
The writes in flight end as usual. ``STATUS.idle`` rises when the last dump has been sent, and ``STATUS.drained`` when
the last write has ended as well. A beat accepted at the clock edge at which the response of the enabling or
disabling write is first offered still sees the old enable.

A packet whose header was kept holds its place until its last data beat arrives or a header ends it short. So when
the source stops in the middle of a packet, the block does not become drained until the source sends another beat
or header, or the block is reset.

Where requests meet
-------------------

* A read and the write that reuses its slot. The writer reuses the slot of frame k for frame ``k + 2^F`` only after it
  has accepted that frame's first header, which makes k expired. A read whose last data beat is accepted after that
  header gives expired, and one whose last beat came before it read the old frame whole, because the new frame's
  writes start only once its packet is complete.
* A restart during a dump. Reads in flight for the beam give expired, because the restart count changed. Frames below
  the new start are expired, and frames above the new newest frame wait as usual.
* A packet for an open frame while the frame is dumped. Open frames have not landed, so the dump waits for them and
  never reads a frame that can still be written.
* A trigger during a drain is dropped and counted. A register write that needs idle or drained is refused until then.
* A register write and a trigger in the same clock. The write is checked against the queue as it is at that edge, so
  the write is either refused or applied before the trigger's dump starts, and never both.

Budgets
-------

=============================== =========================================================================================
budget                          figure
=============================== =========================================================================================
input rate                      one beat a clock with no drop, with 100 cycles of write-response latency and a memory
                                that takes one W beat a clock (``D + 1`` input beats become ``D + 1`` W beats)
dump rate                       at least 90% of one R beat a clock on the large build, with 100 cycles of read latency and
                                a free dump stream
window arithmetic               one channel a clock
clock                           2,604 ps
=============================== =========================================================================================
