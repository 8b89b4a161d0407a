// Sorting network properties, shared by the checkers and the proof harnesses
//
// The including module defines COUNT, KEY_WIDTH, TAG_WIDTH and KEY_SIGNED. A set is COUNT
// elements of {key, tag}, element 0 in the low bits.

localparam int PROP_ELEM_WIDTH = KEY_WIDTH + TAG_WIDTH;
localparam int PROP_SET_WIDTH = COUNT * PROP_ELEM_WIDTH;
localparam int PROP_SUM_WIDTH = PROP_ELEM_WIDTH + $clog2(COUNT) + 1;
localparam int PROP_COUNT_WIDTH = $clog2(COUNT) + 3;

function automatic logic [PROP_ELEM_WIDTH-1:0] prop_elem(input logic [PROP_SET_WIDTH-1:0] set,
                                                         input int index);
  return set[index*PROP_ELEM_WIDTH+:PROP_ELEM_WIDTH];
endfunction

// Keys compare as unsigned once the sign bit is flipped
function automatic logic [KEY_WIDTH-1:0] prop_key(input logic [PROP_SET_WIDTH-1:0] set,
                                                  input int index);
  logic [KEY_WIDTH-1:0] key;
  key = set[index*PROP_ELEM_WIDTH+TAG_WIDTH+:KEY_WIDTH];
  if (KEY_SIGNED != 0) key[KEY_WIDTH-1] = ~key[KEY_WIDTH-1];
  return key;
endfunction

function automatic logic prop_ascending(input logic [PROP_SET_WIDTH-1:0] set);
  logic ok;
  ok = 1'b1;
  for (int index = 0; index < COUNT - 1; index++) begin
    if (prop_key(set, index) > prop_key(set, index + 1)) ok = 1'b0;
  end
  return ok;
endfunction

function automatic logic prop_descending(input logic [PROP_SET_WIDTH-1:0] set);
  logic ok;
  ok = 1'b1;
  for (int index = 0; index < COUNT - 1; index++) begin
    if (prop_key(set, index) < prop_key(set, index + 1)) ok = 1'b0;
  end
  return ok;
endfunction

function automatic logic [PROP_COUNT_WIDTH-1:0] prop_count(
    input logic [PROP_SET_WIDTH-1:0] set, input logic [PROP_ELEM_WIDTH-1:0] value);
  logic [PROP_COUNT_WIDTH-1:0] count;
  count = 0;
  for (int index = 0; index < COUNT; index++) begin
    if (prop_elem(set, index) == value) count++;
  end
  return count;
endfunction

// Sums of keys, tags and their products, which fix the multiset when keys and tags are one bit
function automatic logic [PROP_SUM_WIDTH-1:0] prop_key_sum(input logic [PROP_SET_WIDTH-1:0] set);
  logic [PROP_SUM_WIDTH-1:0] sum;
  sum = '0;
  for (int index = 0; index < COUNT; index++) sum += PROP_SUM_WIDTH'(prop_key(set, index));
  return sum;
endfunction

function automatic logic [PROP_SUM_WIDTH-1:0] prop_tag_sum(input logic [PROP_SET_WIDTH-1:0] set);
  logic [PROP_SUM_WIDTH-1:0] sum;
  sum = '0;
  for (int index = 0; index < COUNT; index++) sum += PROP_SUM_WIDTH'(set[index*PROP_ELEM_WIDTH+:TAG_WIDTH]);
  return sum;
endfunction

function automatic logic [PROP_SUM_WIDTH-1:0] prop_pair_sum(input logic [PROP_SET_WIDTH-1:0] set);
  logic [PROP_SUM_WIDTH-1:0] sum;
  sum = '0;
  for (int index = 0; index < COUNT; index++)
    sum += PROP_SUM_WIDTH'(prop_key(set, index)) * PROP_SUM_WIDTH'(set[index*PROP_ELEM_WIDTH+:TAG_WIDTH]);
  return sum;
endfunction

function automatic logic prop_conserved(input logic [PROP_SET_WIDTH-1:0] source_set,
                                        input logic [PROP_SET_WIDTH-1:0] result_set);
  return (prop_key_sum(source_set) == prop_key_sum(result_set)) &&
      (prop_tag_sum(source_set) == prop_tag_sum(result_set)) &&
      (prop_pair_sum(source_set) == prop_pair_sum(result_set));
endfunction

// The result holds the largest COUNT elements of two sets, so it is a sub-multiset of both, and
// every element with a key above its smallest key was kept
function automatic logic prop_top(input logic [PROP_SET_WIDTH-1:0] first,
                                  input logic [PROP_SET_WIDTH-1:0] second,
                                  input logic [PROP_SET_WIDTH-1:0] result);
  logic ok;
  logic [KEY_WIDTH-1:0] least;
  logic [PROP_COUNT_WIDTH-1:0] above_in;
  logic [PROP_COUNT_WIDTH-1:0] above_out;
  ok = 1'b1;
  least = prop_key(result, 0);
  for (int index = 0; index < COUNT; index++) begin
    if (prop_count(result, prop_elem(result, index)) >
        prop_count(first, prop_elem(result, index)) + prop_count(second, prop_elem(result, index)))
      ok = 1'b0;
    if (prop_key(result, index) < least) least = prop_key(result, index);
  end
  above_in  = 0;
  above_out = 0;
  for (int index = 0; index < COUNT; index++) begin
    if (prop_key(first, index) > least) above_in++;
    if (prop_key(second, index) > least) above_in++;
    if (prop_key(result, index) > least) above_out++;
  end
  return ok && (above_in == above_out);
endfunction
