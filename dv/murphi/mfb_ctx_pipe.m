-- Context manager, bank tables and unit pipeline, one rule firing per clock

const
  ACTIVE : 2;       -- runs start with one up to this many active series
  BANKS : 2;
  UNITS : 2;        -- unit 0 retires on the end marker, unit 1 after a tail
  BLOCKS : 4;       -- block numbers are kept modulo this
  WRITES : 2;       -- writebacks the memory may hold at once
  SLOTS : 2;        -- slots per series, the first carries the start marker
  RETIRE_ON_FLIP : false;   -- retire only when the next series arrives

type
  series_t : 0..ACTIVE-1;
  bank_t : 0..BANKS-1;
  unit_t : 0..UNITS-1;
  block_t : 0..BLOCKS-1;
  slot_t : 0..SLOTS-1;
  write_count_t : 0..WRITES;

  ctx_state_t : enum { FREE, LOADING, LOADED, RUNNING, RETIRING, QUEUED, WRITING };
  unit_state_t : enum { EMPTY, FILLED, IN_USE, DONE };

  -- a record beat, valid once a writeback has landed there
  word_t : record
    valid : boolean;
    block : block_t;
  end;

  ctx_bank_t : record
    state : ctx_state_t;
    series : series_t;
    block : block_t;
    beat : unit_t;
    absent : boolean;
    first : word_t;
    retired : array [unit_t] of boolean;
  end;

  unit_bank_t : record
    state : unit_state_t;
    series : series_t;
    word : word_t;
  end;

  marker_t : record
    valid : boolean;
    start : boolean;
    finish : boolean;
    bank : bank_t;
    series : series_t;
    block : block_t;
  end;

  tail_t : record
    valid : boolean;
    bank : bank_t;
    block : block_t;
  end;

  unit_entry_t : record
    bank : array [bank_t] of unit_bank_t;
    tail : tail_t;
  end;

  write_entry_t : record
    series : series_t;
    received : 0..UNITS;
    landed : array [unit_t] of boolean;
    data : array [unit_t] of word_t;
  end;

  state_t : record
    -- header stream
    hdr_valid : boolean;
    hdr_series : series_t;
    hdr_block : block_t;
    next_series : series_t;
    active : 1..ACTIVE;
    sent : array [series_t] of block_t;

    -- context manager
    bank : array [bank_t] of ctx_bank_t;
    fetch_ptr : bank_t;
    start_ptr : bank_t;
    reads : array [bank_t] of bank_t;
    read_count : 0..BANKS;

    -- scheduler and pipeline
    sched_valid : boolean;
    sched_bank : bank_t;
    sched_slot : slot_t;
    stage : array [unit_t] of marker_t;
    unit : array [unit_t] of unit_entry_t;

    -- memory
    writes : array [0..WRITES-1] of write_entry_t;
    write_count : write_count_t;
    mem : array [series_t] of array [unit_t] of word_t;

    -- ghost state for the checks
    written : array [series_t] of block_t;
    ever_written : array [series_t] of boolean;
    expect_series : series_t;
  end;

var
  st : state_t;

function series_busy(o : state_t; s : series_t) : boolean;
begin
  for b : bank_t do
    if o.bank[b].state != FREE & o.bank[b].series = s then
      return true;
    end;
  end;
  for i : 0..WRITES-1 do
    if i < o.write_count & o.writes[i].series = s then
      return true;
    end;
  end;
  return false;
end;

procedure clear_marker(var m : marker_t);
begin
  m.valid := false;
  undefine m.start;
  undefine m.finish;
  undefine m.bank;
  undefine m.series;
  undefine m.block;
end;

procedure free_ctx_bank(var e : ctx_bank_t);
begin
  e.state := FREE;
  undefine e.series;
  undefine e.block;
  undefine e.beat;
  undefine e.absent;
  undefine e.first;
  undefine e.retired;
end;

procedure free_unit_bank(var e : unit_bank_t);
begin
  e.state := EMPTY;
  undefine e.series;
  undefine e.word;
end;

-- unit u retires bank b after finishing block k
procedure retire(var n : state_t; u : unit_t; b : bank_t; k : block_t);
begin
  assert n.unit[u].bank[b].state = IN_USE "unit retired a bank it was not using";
  n.unit[u].bank[b].state := DONE;
  n.unit[u].bank[b].word.valid := true;
  n.unit[u].bank[b].word.block := (k + 1) % BLOCKS;
  assert n.bank[b].state = RETIRING & !n.bank[b].retired[u] "retire pulse for a bank not retiring";
  n.bank[b].retired[u] := true;
end;

ruleset n : 1..ACTIVE do
startstate "reset"
begin
  st.active := n;
  st.hdr_valid := false;
  undefine st.hdr_series;
  undefine st.hdr_block;
  st.next_series := 0;
  for b : bank_t do
    free_ctx_bank(st.bank[b]);
  end;
  st.fetch_ptr := 0;
  st.start_ptr := 0;
  undefine st.reads;
  st.read_count := 0;
  st.sched_valid := false;
  undefine st.sched_bank;
  undefine st.sched_slot;
  for u : unit_t do
    clear_marker(st.stage[u]);
    for b : bank_t do
      free_unit_bank(st.unit[u].bank[b]);
    end;
    st.unit[u].tail.valid := false;
    undefine st.unit[u].tail.bank;
    undefine st.unit[u].tail.block;
  end;
  undefine st.writes;
  st.write_count := 0;
  for s : series_t do
    st.sent[s] := 0;
    st.written[s] := 0;
    st.ever_written[s] := false;
    for u : unit_t do
      st.mem[s][u].valid := false;
      undefine st.mem[s][u].block;
    end;
  end;
  st.expect_series := 0;
end;
end;

ruleset header_go : boolean do
ruleset read_go : boolean do
ruleset land_go : boolean do
ruleset response_go : boolean do
ruleset tail_go : boolean do
rule "clock"
  -- an idle memory has no choice to make
  (!read_go | st.read_count > 0)
  & (!land_go | st.write_count > 0)
  & (!response_go | st.write_count > 0)
  & (!tail_go | st.unit[UNITS-1].tail.valid)
  & (!header_go | !st.hdr_valid)
==>
var o : state_t;
    b : bank_t;
    i : unit_t;
    s : series_t;
    w : word_t;
    m : marker_t;
    found : boolean;
    read_done : boolean;
    q : bank_t;
begin
  o := st;
  read_done := false;

  -- header descriptor from the ingest
  if header_go then
    st.hdr_valid := true;
    st.hdr_series := o.next_series;
    st.hdr_block := o.sent[o.next_series];
    st.sent[o.next_series] := (o.sent[o.next_series] + 1) % BLOCKS;
    st.next_series := (o.next_series + 1) % o.active;
  end;

  -- fetch issue, checked against every bank and every write in flight
  b := o.fetch_ptr;
  if o.hdr_valid & o.bank[b].state = FREE & !series_busy(o, o.hdr_series) then
    st.bank[b].state := LOADING;
    st.bank[b].series := o.hdr_series;
    st.bank[b].block := o.hdr_block;
    st.bank[b].beat := 0;
    st.bank[b].absent := false;
    for u : unit_t do
      st.bank[b].retired[u] := false;
    end;
    st.reads[o.read_count] := b;
    st.read_count := o.read_count + 1;
    st.fetch_ptr := (b + 1) % BANKS;
    st.hdr_valid := false;
    undefine st.hdr_series;
    undefine st.hdr_block;
  end;

  -- read beat onto the load bus, sampled from memory as it stands
  if read_go then
    b := o.reads[0];
    i := o.bank[b].beat;
    s := o.bank[b].series;
    w := o.mem[s][i];
    assert o.bank[b].state = LOADING "read data for a bank that is not loading";
    assert o.unit[i].bank[b].state = EMPTY "bank loaded while in use";
    st.unit[i].bank[b].state := FILLED;
    st.unit[i].bank[b].series := s;
    if w.valid then
      st.unit[i].bank[b].word := w;
    else
      undefine st.unit[i].bank[b].word;
    end;
    if i = 0 then
      st.bank[b].first := w;
    end;
    if i = UNITS-1 then
      -- verdict: absent, continuous or gap
      st.bank[b].absent := !w.valid | !o.bank[b].first.valid | w.block != o.bank[b].first.block;
      if st.bank[b].absent then
        assert !o.ever_written[s] "last record written was read as torn or missing";
      else
        assert w.block = o.written[s] "fetch returned a stale record";
        assert w.block = o.bank[b].block "continuous series flagged as a gap";
      end;
      st.bank[b].state := LOADED;
      undefine st.bank[b].beat;
      undefine st.bank[b].first;
      read_done := true;
    else
      st.bank[b].beat := i + 1;
    end;
  end;

  -- scheduler: slots of the running series, then the next loaded one
  clear_marker(m);
  if o.sched_valid then
    b := o.sched_bank;
    m.valid := true;
    m.start := false;
    m.finish := (o.sched_slot = SLOTS-1);
    m.bank := b;
    m.series := o.bank[b].series;
    m.block := o.bank[b].block;
    if o.sched_slot = SLOTS-1 then
      st.sched_valid := false;
      undefine st.sched_bank;
      undefine st.sched_slot;
      st.bank[b].state := RETIRING;
    else
      st.sched_slot := o.sched_slot + 1;
    end;
  elsif o.bank[o.start_ptr].state = LOADED then
    b := o.start_ptr;
    assert o.bank[b].series = o.expect_series "series started out of header order";
    st.expect_series := (o.expect_series + 1) % o.active;
    m.valid := true;
    m.start := true;
    m.finish := (SLOTS = 1);
    m.bank := b;
    m.series := o.bank[b].series;
    m.block := o.bank[b].block;
    st.bank[b].state := RUNNING;
    st.start_ptr := (b + 1) % BANKS;
    st.sched_valid := true;
    st.sched_bank := b;
    st.sched_slot := 1;
  end;

  -- pipeline stages in front of each unit
  st.stage[0] := m;
  for u : 1..UNITS-1 do
    st.stage[u] := o.stage[u-1];
  end;

  -- units: activate on the start marker, retire after the end marker
  for u : unit_t do
    m := o.stage[u];
    if m.valid & m.start then
      b := m.bank;
      assert o.unit[u].bank[b].state = FILLED & o.unit[u].bank[b].series = m.series
        "unit activated a bank that does not hold its series";
      st.unit[u].bank[b].state := IN_USE;
      if RETIRE_ON_FLIP then
        for k : bank_t do
          if k != b & st.unit[u].bank[k].state = IN_USE & o.bank[k].state = RETIRING then
            retire(st, u, k, o.bank[k].block);
          end;
        end;
      end;
    end;
    if m.valid & m.finish & !RETIRE_ON_FLIP then
      if u < UNITS-1 then
        retire(st, u, m.bank, m.block);
      else
        -- the tail is shorter than a series, so an older tail ends here
        if o.unit[u].tail.valid then
          retire(st, u, o.unit[u].tail.bank, o.unit[u].tail.block);
        end;
        st.unit[u].tail.valid := true;
        st.unit[u].tail.bank := m.bank;
        st.unit[u].tail.block := m.block;
      end;
    end;
  end;
  if tail_go & !(o.stage[UNITS-1].valid & o.stage[UNITS-1].finish) then
    retire(st, UNITS-1, o.unit[UNITS-1].tail.bank, o.unit[UNITS-1].tail.block);
    st.unit[UNITS-1].tail.valid := false;
    undefine st.unit[UNITS-1].tail.bank;
    undefine st.unit[UNITS-1].tail.block;
  end;

  -- every unit retired: queue the writeback
  for k : bank_t do
    if o.bank[k].state = RETIRING
       & forall u : unit_t do o.bank[k].retired[u] endforall then
      st.bank[k].state := QUEUED;
    end;
  end;

  -- writeback: address with the first beat, then one beat a clock
  found := false;
  for k : bank_t do
    if o.bank[k].state = WRITING then
      found := true;
      q := k;
    end;
  end;
  if !found & o.write_count < WRITES then
    for k : bank_t do
      if !found & o.bank[k].state = QUEUED then
        found := true;
        q := k;
        st.bank[k].state := WRITING;
        st.bank[k].beat := 0;
        st.writes[o.write_count].series := o.bank[k].series;
        st.writes[o.write_count].received := 0;
        for u : unit_t do
          st.writes[o.write_count].landed[u] := false;
        end;
        undefine st.writes[o.write_count].data;
        st.write_count := o.write_count + 1;
      end;
    end;
  end;
  if found then
    if o.bank[q].state = WRITING then
      i := o.bank[q].beat;
    else
      i := 0;
    end;
    s := o.bank[q].series;
    assert o.unit[i].bank[q].state = DONE & o.unit[i].bank[q].series = s
      "writeback read a bank that has not retired";
    assert o.unit[i].bank[q].word.block = (o.bank[q].block + 1) % BLOCKS
      "writeback gathered a result of another block";
    st.writes[st.write_count - 1].data[i] := o.unit[i].bank[q].word;
    st.writes[st.write_count - 1].received := i + 1;
    free_unit_bank(st.unit[i].bank[q]);
    if i = UNITS-1 then
      st.written[s] := (o.bank[q].block + 1) % BLOCKS;
      st.ever_written[s] := true;
      free_ctx_bank(st.bank[q]);
    else
      st.bank[q].beat := i + 1;
    end;
  end;

  -- memory lands the oldest received beat
  if land_go then
    found := false;
    for k : 0..WRITES-1 do
      for u : unit_t do
        if !found & k < o.write_count then
          if u < o.writes[k].received & !o.writes[k].landed[u] then
            found := true;
            st.mem[o.writes[k].series][u] := o.writes[k].data[u];
            st.writes[k].landed[u] := true;
          end;
        end;
      end;
    end;
  end;

  -- read tracking, after this clock's fetch has been queued
  if read_done then
    for k : 0..BANKS-2 do
      if k + 1 < st.read_count then
        st.reads[k] := st.reads[k+1];
      end;
    end;
    undefine st.reads[st.read_count - 1];
    st.read_count := st.read_count - 1;
  end;

  -- write response releases the series
  if response_go then
    if o.writes[0].received = UNITS
       & forall u : unit_t do o.writes[0].landed[u] endforall then
      for k : 0..WRITES-2 do
        if k + 1 < st.write_count then
          st.writes[k] := st.writes[k+1];
        end;
      end;
      undefine st.writes[st.write_count - 1];
      st.write_count := st.write_count - 1;
    end;
  end;
end;
end;
end;
end;
end;
end;

-- progress
liveness "first series keeps being written" st.written[0] = 0;
liveness "first series moves on" st.written[0] = 1;
liveness "last series keeps being written" st.written[st.active-1] = 2;
