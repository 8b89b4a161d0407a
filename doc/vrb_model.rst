Ring-buffer ordering model
==========================

The read rules of the ring-buffer controller are a memory ordering protocol. The reader must never report a packet
valid when its slot was rewritten while it was being read, and the memory gives no order between the read channels
and the write channels. ``dv/murphi/mfb_vrb_read.m`` checks the rules in Murphi before the reader's RTL was written,
at the smallest size where a frame's slot is reused: one beam, one channel, a ring of four frames, frame numbers 0 to
5 from the source, one restart to a lower frame, one packet waiting to be written and one burst being written, one
packet being read, one write error and one read error. ``make model`` builds it with rumur and runs it outside CI.

============== ============================================================ ============= ==============
model          what it holds                                                states        time
============== ============================================================ ============= ==============
mfb_vrb_read   the source, the beam's frame state, the writer, a memory      12,014,032    90 s on two
               that lands data beats and tags at any time, the reader                      threads
============== ============================================================ ============= ==============

It checks three things:

* a packet reported valid holds, in every data beat, the data of its own frame in the generation of its tag;
* every write of a landed frame has ended, and a landed frame is never one of the two open frames;
* no state is stuck (rumur's deadlock check).

Reachability checks (cover statements, which fail the run when never hit) show that the model reaches a valid
packet, a valid packet after the restart, an expiry at the recheck, a missing packet and a read error. Without them a
ring that expires every frame as it lands would pass vacuously.

Abstractions
------------

A packet is two data beats and a tag, and a data beat holds the frame number and generation that wrote it, so a read
that mixes two writes shows as a beat of the wrong frame. The source sends frames in ascending order and may skip one
(a gap). Any kept packet may instead be dropped short or for room after its header has moved the frame state. The
writer handles one burst at a time. The memory lands the beats of a data burst in order but at any time relative to
the reads, and the reader takes the tag and then each data beat at any time relative to the writes. A wait may end
at any time, which stands for the wait limit and for a disable. Channels, the dump stream and the window arithmetic
are left out, because they do not touch the ordering. The model uses frame numbers, not sample indices, and a fixed
epoch.

Findings
--------

Three weakened copies of the model, each checked once, show why the rules have their present form.

* Without the recheck at the last data beat, a packet is reported valid with a beat of the frame that reuses its
  slot. The header of frame k + 4 arrives while frame k is being read, and its data lands between the tag and the last
  data beat. The controller's test ``vrb_states.test_overwrite_while_dump_stalled`` holds the dump stream back while
  the writer overwrites the dumped frames, and none of them may be valid.
* With the recheck but without the comparison of restart counts, a packet read across a restart to a lower frame is
  reported valid with data of the old generation, because the newest frame falls back below the read frame's reuse
  distance (finding V2 of the design review). ``vrb_restart.test_restart_with_reads_in_flight`` restarts a beam while
  the first reads of a dump are in flight.
* When a dropped packet moves the landed frame at once instead of in write order, a frame is taken as landed while
  the write of an earlier kept packet of that frame is still in flight, so a dump could read it before its tag lands
  and report it missing. The landed
  frame therefore moves only when the packet at the head of the write order ends its writes, and a dropped packet
  keeps its place in that order. ``unit_vrb_wr.test_landed_in_write_order`` and
  ``vrb_input.test_room_drop_with_tag_outstanding`` drop packets for room while an earlier frame's tag write is
  outstanding, and that frame must land with its tag's response and be dumped valid.

Decisions
---------

We had to fix these points to write the model, and the specification and the RTL follow them.

* The frame state moves when a header is accepted, before the packet is written, so the writer never writes a slot
  whose new frame the reader cannot see yet.
* The landed frame is the newest frame at a packet's acceptance, minus two, published when that packet's writes end
  (or its dropped place is reached) and only while no restart has come since. A restart clears it.
* The tag is written only after the data burst's OKAY response, and a data error leaves the old tag.
* The reader reads the tag before the data, and tests the expiry and the restart count after the last data beat.
  The test at issue is kept because it saves reads that would expire anyway, not for safety.
* A beam with no packet since enable has no expired frames, and its frames wait.
