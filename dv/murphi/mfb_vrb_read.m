-- Ring-buffer read rules against a memory whose reads and writes are not ordered

const
  FRAMES : 6;        -- frame numbers the source sends, from 0
  RING : 4;          -- frames per beam in the ring (2^F)
  BEATS : 2;         -- data beats of a packet
  QUEUE : 1;         -- packets accepted and not yet written
  RESTARTS : 1;      -- restarts of the source to a lower index
  WRITE_ERRORS : 1;  -- error responses the memory may give to writes
  READ_ERRORS : 1;   -- error responses the memory may give to reads

type
  frame_t : 0..FRAMES-1;
  slot_t : 0..RING-1;
  beat_t : 0..BEATS-1;
  gen_t : 0..RESTARTS;
  queue_count_t : 0..QUEUE;

  -- what a slot's data beat or tag holds
  word_t : record
    valid : boolean;
    frame : frame_t;
    gen : gen_t;
  end;

  -- an accepted packet, or the place of a dropped one in the write order
  packet_t : record
    dropped : boolean;
    frame : frame_t;
    gen : gen_t;
    publish_valid : boolean;
    publish : frame_t;
  end;

  write_phase_t : enum { W_IDLE, W_DATA, W_DATA_RESP, W_TAG, W_TAG_RESP };
  read_phase_t : enum { R_IDLE, R_WAIT, R_READ, R_DONE };
  state_t : enum { VALID, EXPIRED, MISSING, UNWRITTEN, READ_ERROR };

var
  -- source
  next_frame : frame_t;
  source_done : boolean;
  restarts_left : 0..RESTARTS;

  -- beam state, updated when a header is accepted
  live : boolean;
  newest : frame_t;
  start : frame_t;
  gen : gen_t;
  landed_valid : boolean;
  landed : frame_t;

  -- writer: accepted packets in order, and the one being written
  queue : array [0..QUEUE-1] of packet_t;
  queue_count : queue_count_t;
  write_phase : write_phase_t;
  write_packet : packet_t;
  write_beat : 0..BEATS;
  write_error : boolean;
  write_errors_left : 0..WRITE_ERRORS;

  -- frames with a kept packet whose writes have not ended
  writing : array [frame_t] of boolean;

  -- memory, one slot a frame of the ring
  data : array [slot_t] of array [beat_t] of word_t;
  tag : array [slot_t] of word_t;

  -- reader: one packet of a dump at a time
  read_phase : read_phase_t;
  read_frame : frame_t;
  read_gen : gen_t;
  read_tag_match : boolean;
  read_data_match : array [beat_t] of boolean;
  read_count : 0..BEATS+1;
  read_error : boolean;
  read_errors_left : 0..READ_ERRORS;
  read_state : state_t;
  read_rechecked : boolean;

function expired(k : frame_t) : boolean;
begin
  return !live | k < start | newest > k + RING - 1;
end;

function has_landed(k : frame_t) : boolean;
begin
  return landed_valid & k <= landed;
end;

function ring_slot(k : frame_t) : slot_t;
begin
  return k % RING;
end;

procedure push(p : packet_t);
begin
  queue[queue_count] := p;
  queue_count := queue_count + 1;
end;

procedure pop();
begin
  for i : 0..QUEUE-1 do
    if i < QUEUE - 1 then
      queue[i] := queue[i + 1];
    end;
  end;
  undefine queue[QUEUE - 1];
  queue_count := queue_count - 1;
end;

-- a packet's writes have ended, so every frame up to its publish value has landed
procedure retire(p : packet_t);
begin
  if !p.dropped then
    writing[p.frame] := false;
  end;
  if p.gen = gen & p.publish_valid then
    if !landed_valid | landed < p.publish then
      landed_valid := true;
      landed := p.publish;
    end;
  end;
end;

procedure clear_read();
begin
  read_phase := R_IDLE;
  undefine read_frame;
  undefine read_gen;
  undefine read_tag_match;
  undefine read_data_match;
  read_count := 0;
  read_error := false;
  undefine read_state;
  read_rechecked := false;
end;

startstate "reset"
begin
  next_frame := 0;
  source_done := false;
  restarts_left := RESTARTS;
  live := false;
  undefine newest;
  undefine start;
  gen := 0;
  landed_valid := false;
  undefine landed;
  undefine queue;
  queue_count := 0;
  for f : frame_t do
    writing[f] := false;
  end;
  write_phase := W_IDLE;
  undefine write_packet;
  write_beat := 0;
  write_error := false;
  write_errors_left := WRITE_ERRORS;
  for s : slot_t do
    for b : beat_t do
      data[s][b].valid := false;
      undefine data[s][b].frame;
      undefine data[s][b].gen;
    end;
    tag[s].valid := false;
    undefine tag[s].frame;
    undefine tag[s].gen;
  end;
  read_errors_left := READ_ERRORS;
  clear_read();
end;

-- header of the next packet, kept or dropped after the frame state has moved
ruleset keep : boolean do
ruleset skip : 0..1 do
rule "header"
  !source_done & queue_count < QUEUE & next_frame + skip < FRAMES
==>
var
  p : packet_t;
begin
  if !live then
    live := true;
    start := next_frame + skip;
  end;
  newest := next_frame + skip;
  p.dropped := !keep;
  if keep then
    writing[newest] := true;
  end;
  p.frame := newest;
  p.gen := gen;
  p.publish_valid := newest >= 2;
  if newest >= 2 then
    p.publish := newest - 2;
  else
    undefine p.publish;
  end;
  push(p);
  if newest = FRAMES - 1 then
    source_done := true;
  else
    next_frame := newest + 1;
  end;
end;
end;
end;

-- the source restarts its count at a lower frame
ruleset low : frame_t do
rule "restart header"
  live & restarts_left > 0 & queue_count < QUEUE & low < newest
==>
var
  p : packet_t;
begin
  restarts_left := restarts_left - 1;
  gen := gen + 1;
  start := low;
  newest := low;
  landed_valid := false;
  undefine landed;
  p.dropped := false;
  writing[low] := true;
  p.frame := low;
  p.gen := gen;
  p.publish_valid := low >= 2;
  if low >= 2 then
    p.publish := low - 2;
  else
    undefine p.publish;
  end;
  push(p);
  source_done := low = FRAMES - 1;
  if low < FRAMES - 1 then
    next_frame := low + 1;
  end;
end;
end;

-- writer
rule "drop reaches the head"
  write_phase = W_IDLE & queue_count > 0 & queue[0].dropped
==>
begin
  retire(queue[0]);
  pop();
end;

rule "issue data burst"
  write_phase = W_IDLE & queue_count > 0 & !queue[0].dropped
==>
begin
  write_packet := queue[0];
  pop();
  write_phase := W_DATA;
  write_beat := 0;
end;

-- the memory lands data beats in order, at any time
ruleset fail : boolean do
rule "land data beat"
  write_phase = W_DATA & (!fail | write_errors_left > 0)
==>
begin
  if fail then
    write_errors_left := write_errors_left - 1;
    write_error := true;
  end;
  data[ring_slot(write_packet.frame)][write_beat].valid := true;
  data[ring_slot(write_packet.frame)][write_beat].frame := write_packet.frame;
  data[ring_slot(write_packet.frame)][write_beat].gen := write_packet.gen;
  write_beat := write_beat + 1;
  if write_beat = BEATS then
    write_phase := W_DATA_RESP;
  end;
end;
end;

rule "data response"
  write_phase = W_DATA_RESP
==>
begin
  if write_error then
    write_error := false;
    retire(write_packet);
    undefine write_packet;
    write_beat := 0;
    write_phase := W_IDLE;
  else
    write_phase := W_TAG;
  end;
end;

rule "land tag"
  write_phase = W_TAG
==>
begin
  tag[ring_slot(write_packet.frame)].valid := true;
  tag[ring_slot(write_packet.frame)].frame := write_packet.frame;
  tag[ring_slot(write_packet.frame)].gen := write_packet.gen;
  write_phase := W_TAG_RESP;
end;

rule "tag response"
  write_phase = W_TAG_RESP
==>
begin
  retire(write_packet);
  undefine write_packet;
  write_beat := 0;
  write_phase := W_IDLE;
end;

-- reader
ruleset k : frame_t do
rule "dump visits a packet"
  read_phase = R_IDLE
==>
begin
  read_frame := k;
  if expired(k) then
    read_state := EXPIRED;
    read_phase := R_DONE;
  else
    read_phase := R_WAIT;
  end;
end;
end;

rule "frame lands"
  read_phase = R_WAIT & has_landed(read_frame)
==>
begin
  if expired(read_frame) then
    read_state := EXPIRED;
    read_phase := R_DONE;
  else
    read_gen := gen;
    read_count := 0;
    read_phase := R_READ;
  end;
end;

rule "wait runs out"
  read_phase = R_WAIT
==>
begin
  read_state := UNWRITTEN;
  read_phase := R_DONE;
end;

-- tag first, then the data beats, each read from memory at any time
ruleset fail : boolean do
rule "read beat"
  read_phase = R_READ & (!fail | read_errors_left > 0)
==>
var
  s : slot_t;
begin
  s := ring_slot(read_frame);
  if fail then
    read_errors_left := read_errors_left - 1;
    read_error := true;
  end;
  if read_count = 0 then
    read_tag_match := tag[s].valid & tag[s].frame = read_frame & tag[s].gen = read_gen;
  else
    read_data_match[read_count - 1] := data[s][read_count - 1].valid
      & data[s][read_count - 1].frame = read_frame & data[s][read_count - 1].gen = read_gen;
  end;
  read_count := read_count + 1;
  if read_count = BEATS + 1 then
    read_rechecked := true;
    if expired(read_frame) | gen != read_gen then
      read_state := EXPIRED;
    elsif read_error then
      read_state := READ_ERROR;
    elsif read_tag_match then
      read_state := VALID;
    else
      read_state := MISSING;
    end;
    read_phase := R_DONE;
  end;
end;
end;

rule "packet reported"
  read_phase = R_DONE
==>
begin
  clear_read();
end;

-- a packet reported valid holds its frame's data in the generation of its tag
invariant "valid packets hold their frame"
  read_phase = R_DONE & read_state = VALID
  ->
  forall b : beat_t do
    read_data_match[b]
  end;

-- every write of a landed frame has ended
invariant "landed frames are written"
  forall f : frame_t do
    landed_valid & f <= landed & live & f >= start -> !writing[f]
  end;

-- a landed frame is never one of the open frames
invariant "landed frames are closed"
  landed_valid -> live & landed + 2 <= newest;

cover "a valid packet" read_phase = R_DONE & read_state = VALID;
cover "expired at the recheck" read_phase = R_DONE & read_state = EXPIRED & read_rechecked;
cover "a missing packet" read_phase = R_DONE & read_state = MISSING;
cover "a read error" read_phase = R_DONE & read_state = READ_ERROR;
cover "a valid packet after a restart" read_phase = R_DONE & read_state = VALID & read_gen = RESTARTS;
