-- Context port messages against a memory that reorders reads and writes

const
  ACTIVE : 2;       -- runs start with one up to this many active series
  BANKS : 2;
  BEATS : 2;        -- record beats kept: first and last
  BLOCKS : 4;       -- block numbers are kept modulo this
  READS : 2;        -- reads outstanding at once
  WRITES : 2;       -- writes outstanding at once
  ERRORS : 1;       -- error responses the memory may give
  RESETS : 1;       -- resets in mid-traffic

type
  series_t : 0..ACTIVE-1;
  bank_t : 0..BANKS-1;
  beat_t : 0..BEATS-1;
  block_t : 0..BLOCKS-1;
  read_count_t : 0..READS;
  write_count_t : 0..WRITES;

  bank_state_t : enum { FREE, LOADING, LOADED, RUNNING, RETIRING, QUEUED, WRITING };

  -- one stored beat, valid only once a writeback has landed there
  word_t : record
    valid : boolean;
    block : block_t;
  end;

  bank_entry_t : record
    state : bank_state_t;
    series : series_t;
    block : block_t;
    beat : beat_t;
    absent : boolean;
    data : array [beat_t] of word_t;
  end;

  -- memory side of a read burst
  read_entry_t : record
    series : series_t;
    beat : beat_t;
  end;

  -- memory side of a write burst
  write_entry_t : record
    series : series_t;
    received : 0..BEATS;
    landed : array [beat_t] of boolean;
    data : array [beat_t] of word_t;
  end;

var
  -- header stream
  hdr_valid : boolean;
  hdr_series : series_t;
  hdr_block : block_t;
  next_series : series_t;
  active : 1..ACTIVE;
  sent : array [series_t] of block_t;

  -- context manager
  bank : array [bank_t] of bank_entry_t;
  fetch_ptr : bank_t;
  start_ptr : bank_t;
  ctx_reads : array [0..READS-1] of bank_t;
  ctx_read_count : read_count_t;
  ctx_writes : array [0..WRITES-1] of series_t;
  ctx_write_count : write_count_t;

  -- channels and memory
  mem_reads : array [0..READS-1] of read_entry_t;
  mem_read_count : read_count_t;
  r_valid : boolean;
  r_word : word_t;
  r_error : boolean;
  r_last : boolean;
  mem_writes : array [0..WRITES-1] of write_entry_t;
  mem_write_count : write_count_t;
  b_valid : boolean;
  b_error : boolean;
  mem : array [series_t] of array [beat_t] of word_t;

  -- ghost state for the checks
  written : array [series_t] of block_t;
  ever_written : array [series_t] of boolean;
  uncertain : array [series_t] of boolean;
  errors_left : 0..ERRORS;
  resets_left : 0..RESETS;

function series_busy(s : series_t) : boolean;
begin
  for b : bank_t do
    if bank[b].state != FREE & bank[b].series = s then
      return true;
    end;
  end;
  for i : 0..WRITES-1 do
    if i < ctx_write_count & ctx_writes[i] = s then
      return true;
    end;
  end;
  return false;
end;

function torn(d : array [beat_t] of word_t) : boolean;
begin
  for i : beat_t do
    if !d[i].valid | d[i].block != d[0].block then
      return true;
    end;
  end;
  return false;
end;

procedure free_bank(b : bank_t);
begin
  bank[b].state := FREE;
  undefine bank[b].series;
  undefine bank[b].block;
  undefine bank[b].beat;
  undefine bank[b].absent;
  undefine bank[b].data;
end;

procedure clear_channels();
begin
  hdr_valid := false;
  undefine hdr_series;
  undefine hdr_block;
  undefine ctx_reads;
  ctx_read_count := 0;
  undefine ctx_writes;
  ctx_write_count := 0;
  undefine mem_reads;
  mem_read_count := 0;
  r_valid := false;
  undefine r_word;
  undefine r_error;
  undefine r_last;
  undefine mem_writes;
  mem_write_count := 0;
  b_valid := false;
  undefine b_error;
  for b : bank_t do
    free_bank(b);
  end;
  fetch_ptr := 0;
  start_ptr := 0;
  next_series := 0;
end;

ruleset n : 1..ACTIVE do
startstate "reset"
begin
  active := n;
  clear_channels();
  for s : series_t do
    sent[s] := 0;
    written[s] := 0;
    ever_written[s] := false;
    uncertain[s] := false;
    for i : beat_t do
      mem[s][i].valid := false;
      undefine mem[s][i].block;
    end;
  end;
  errors_left := ERRORS;
  resets_left := RESETS;
end;
end;

-- header stream
rule "header descriptor"
  !hdr_valid
==>
begin
  hdr_valid := true;
  hdr_series := next_series;
  hdr_block := sent[next_series];
  sent[next_series] := (sent[next_series] + 1) % BLOCKS;
  next_series := (next_series + 1) % active;
end;

-- fetch issue
rule "issue fetch"
  hdr_valid & bank[fetch_ptr].state = FREE & !series_busy(hdr_series)
  & ctx_read_count < READS & mem_read_count < READS
==>
begin
  bank[fetch_ptr].state := LOADING;
  bank[fetch_ptr].series := hdr_series;
  bank[fetch_ptr].block := hdr_block;
  bank[fetch_ptr].beat := 0;
  bank[fetch_ptr].absent := false;
  ctx_reads[ctx_read_count] := fetch_ptr;
  ctx_read_count := ctx_read_count + 1;
  mem_reads[mem_read_count].series := hdr_series;
  mem_reads[mem_read_count].beat := 0;
  mem_read_count := mem_read_count + 1;
  fetch_ptr := (fetch_ptr + 1) % BANKS;
  hdr_valid := false;
  undefine hdr_series;
  undefine hdr_block;
end;

-- memory returns read beats in order, each sampled when it is sent
ruleset fail : boolean do
rule "memory read beat"
  mem_read_count > 0 & !r_valid & (!fail | errors_left > 0)
==>
var s : series_t;
    i : beat_t;
begin
  s := mem_reads[0].series;
  i := mem_reads[0].beat;
  r_valid := true;
  r_error := fail;
  r_last := (i = BEATS-1);
  if fail then
    errors_left := errors_left - 1;
    undefine r_word;
  else
    r_word := mem[s][i];
  end;
  if i = BEATS-1 then
    for k : 0..READS-2 do
      if k + 1 < mem_read_count then
        mem_reads[k] := mem_reads[k+1];
      end;
    end;
    undefine mem_reads[mem_read_count - 1];
    mem_read_count := mem_read_count - 1;
  else
    mem_reads[0].beat := i + 1;
  end;
end;
end;

-- load bus
rule "accept read beat"
  r_valid
==>
var b : bank_t;
    i : beat_t;
    s : series_t;
begin
  if ctx_read_count = 0 then
    error "read data with no read outstanding";
  end;
  b := ctx_reads[0];
  if bank[b].state != LOADING then
    error "read data for a bank that is not loading";
  end;
  i := bank[b].beat;
  if r_last != (i = BEATS-1) then
    error "RLAST on the wrong beat";
  end;
  s := bank[b].series;
  if r_error then
    bank[b].absent := true;
    undefine bank[b].data[i];
  else
    bank[b].data[i] := r_word;
  end;
  r_valid := false;
  undefine r_word;
  undefine r_error;
  undefine r_last;
  if i = BEATS-1 then
    for k : 0..READS-2 do
      if k + 1 < ctx_read_count then
        ctx_reads[k] := ctx_reads[k+1];
      end;
    end;
    undefine ctx_reads[ctx_read_count - 1];
    ctx_read_count := ctx_read_count - 1;
    if !bank[b].absent then
      if torn(bank[b].data) then
        assert uncertain[s] | !ever_written[s] "last record written was read as torn";
        bank[b].absent := true;
      elsif !uncertain[s] then
        assert bank[b].data[0].block = written[s] "fetch returned a stale record";
        assert bank[b].data[0].block = bank[b].block "continuous series flagged as a gap";
      end;
    end;
    undefine bank[b].data;
    bank[b].state := LOADED;
    undefine bank[b].beat;
  else
    bank[b].beat := i + 1;
  end;
end;

-- series start, end and retirement
rule "start series"
  bank[start_ptr].state = LOADED
  & forall b : bank_t do bank[b].state != RUNNING endforall
==>
begin
  bank[start_ptr].state := RUNNING;
  start_ptr := (start_ptr + 1) % BANKS;
end;

ruleset b : bank_t do
rule "end series"
  bank[b].state = RUNNING
==>
begin
  bank[b].state := RETIRING;
end;

rule "every unit retired"
  bank[b].state = RETIRING
==>
begin
  bank[b].state := QUEUED;
end;

-- writeback: address, then every beat
rule "issue writeback"
  bank[b].state = QUEUED
  & forall k : bank_t do bank[k].state != WRITING endforall
  & ctx_write_count < WRITES & mem_write_count < WRITES
==>
var m : write_count_t;
begin
  bank[b].state := WRITING;
  bank[b].beat := 0;
  m := mem_write_count;
  mem_writes[m].series := bank[b].series;
  mem_writes[m].received := 0;
  for i : beat_t do
    mem_writes[m].landed[i] := false;
  end;
  undefine mem_writes[m].data;
  mem_write_count := m + 1;
end;

rule "send write beat"
  bank[b].state = WRITING
==>
var m : write_count_t;
    i : beat_t;
    s : series_t;
begin
  m := mem_write_count - 1;
  i := bank[b].beat;
  s := bank[b].series;
  assert mem_writes[m].series = s & mem_writes[m].received = i "write beat without its address";
  mem_writes[m].data[i].valid := true;
  mem_writes[m].data[i].block := (bank[b].block + 1) % BLOCKS;
  mem_writes[m].received := i + 1;
  if i = BEATS-1 then
    ctx_writes[ctx_write_count] := s;
    ctx_write_count := ctx_write_count + 1;
    written[s] := (bank[b].block + 1) % BLOCKS;
    ever_written[s] := true;
    free_bank(b);
  else
    bank[b].beat := i + 1;
  end;
end;
end;

-- memory lands received beats in any order, independent of reads
ruleset m : 0..WRITES-1 do
ruleset i : beat_t do
rule "memory lands beat"
  m < mem_write_count & i < mem_writes[m].received & !mem_writes[m].landed[i]
==>
begin
  mem[mem_writes[m].series][i] := mem_writes[m].data[i];
  mem_writes[m].landed[i] := true;
end;
end;
end;

-- write responses in order; an error may leave beats unlanded
ruleset fail : boolean do
rule "memory write response"
  mem_write_count > 0 & !b_valid & mem_writes[0].received = BEATS
  & (fail & errors_left > 0
     | !fail & forall i : beat_t do mem_writes[0].landed[i] endforall)
==>
begin
  b_valid := true;
  b_error := fail;
  if fail then
    errors_left := errors_left - 1;
  end;
  for k : 0..WRITES-2 do
    if k + 1 < mem_write_count then
      mem_writes[k] := mem_writes[k+1];
    end;
  end;
  undefine mem_writes[mem_write_count - 1];
  mem_write_count := mem_write_count - 1;
end;
end;

rule "accept write response"
  b_valid
==>
var s : series_t;
begin
  if ctx_write_count = 0 then
    error "write response with no write outstanding";
  end;
  s := ctx_writes[0];
  for k : 0..WRITES-2 do
    if k + 1 < ctx_write_count then
      ctx_writes[k] := ctx_writes[k+1];
    end;
  end;
  undefine ctx_writes[ctx_write_count - 1];
  ctx_write_count := ctx_write_count - 1;
  uncertain[s] := b_error;
  b_valid := false;
  undefine b_error;
end;

-- reset of the block together with the interconnect and memory port
rule "reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  clear_channels();
  for s : series_t do
    uncertain[s] := true;
  end;
end;

-- progress
liveness "first series keeps being written" written[0] = 0;
liveness "first series moves on" written[0] = 1;
liveness "last series keeps being written" written[active-1] = 2;
