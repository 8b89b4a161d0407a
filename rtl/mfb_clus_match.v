// Friends-of-friends match of one candidate against the cluster table
//
// Tests the candidate in the match stage against every entry in parallel: level range and the
// link bounds of each window slot, all relative to the set's index. The update pending in the
// next stage is forwarded by gathering the same tests over the entries that it links. The result
// is the link vector and the first entry to fold, its highest bit. The candidate's level and time
// come in one copy for each group of entries, from registers of their own.
module mfb_clus_match #(
    parameter GROUPS = 8
) (
    match_table,
    match_valid,
    match_level,
    match_time,
    match_pending_valid,
    match_pending_set,
    match_pending_level,
    match_pending_lo,
    match_pending_hi,
    match_target,
    match_link,
    match_pick
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  localparam RW = MFB_REL_W;
  localparam W = MFB_ENTRY_W;
  localparam EW = MFB_EXTENT_W;
  localparam N = MFB_OPEN;

  input wire [N*W-1:0] match_table;
  input wire [N-1:0] match_valid;
  input wire [GROUPS*MFB_LEVEL_W-1:0] match_level;
  input wire [GROUPS*RW-1:0] match_time;
  input wire match_pending_valid;
  input wire [N-1:0] match_pending_set;
  input wire [MFB_LEVEL_W-1:0] match_pending_level;
  input wire [RW-1:0] match_pending_lo;
  input wire [RW-1:0] match_pending_hi;
  input wire [N-1:0] match_target;
  output wire [N-1:0] match_link;
  output wire [N-1:0] match_pick;

  // x - lo >= -D and x - hi <= D, as x against the stored bounds lo - D and hi + D
  function reach_low;
    input [RW-1:0] time_x;
    input [RW-1:0] bound;
    begin
      reach_low = $signed(bound) <= $signed(time_x);
    end
  endfunction

  function reach_high;
    input [RW-1:0] time_x;
    input [RW-1:0] bound;
    begin
      reach_high = $signed(time_x) <= $signed(bound);
    end
  endfunction

  // highest set bit from a log-depth OR of the bits above each one
  function [N-1:0] highest_bit_tree;
    input [N-1:0] bits;
    reg [N-1:0] above;
    integer step;
    integer bit_index;
    begin
      above = {1'b0, bits[N-1:1]};
      for (step = 1; step < N; step = step * 2) begin
        for (bit_index = 0; bit_index + step < N; bit_index = bit_index + 1) begin
          above[bit_index] = above[bit_index] | above[bit_index+step];
        end
      end
      highest_bit_tree = bits & ~above;
    end
  endfunction

  // bits above the set bit of a one-hot vector, from a log-depth OR of the bits up to each one
  function [N-1:0] bits_above;
    input [N-1:0] onehot;
    reg [N-1:0] upto;
    integer step;
    integer bit_index;
    begin
      upto = onehot;
      for (step = 1; step < N; step = step * 2) begin
        for (bit_index = N - 1; bit_index >= step; bit_index = bit_index - 1) begin
          upto[bit_index] = upto[bit_index] | upto[bit_index-step];
        end
      end
      bits_above = upto & ~onehot;
    end
  endfunction

  wire [N-1:0] level_low_ok;
  wire [N-1:0] level_high_ok;
  wire [N*MFB_WINDOW_SLOTS-1:0] slot_valid;
  wire [N*MFB_WINDOW_SLOTS-1:0] slot_low_ok;
  wire [N*MFB_WINDOW_SLOTS-1:0] slot_high_ok;
  wire [N-1:0] plain_link;

  // Match terms
  genvar entry;
  genvar slot;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_match
      localparam GROUP = entry * GROUPS / N;
      wire [W-1:0] e = match_table[entry*W+:W];
      wire [MFB_LEVEL_W-1:0] level = match_level[GROUP*MFB_LEVEL_W+:MFB_LEVEL_W];
      wire [RW-1:0] time_x = match_time[GROUP*RW+:RW];
      wire [MFB_LEVEL_W-1:0] entry_level_lo = e[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W];
      wire [MFB_LEVEL_W-1:0] entry_level_hi = e[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W];
      wire [MFB_WINDOW_SLOTS-1:0] extent_link;

      for (slot = 0; slot < MFB_WINDOW_SLOTS; slot = slot + 1) begin : g_slot
        localparam BASE = MFB_ENTRY_WINDOW_LSB + slot * EW;
        localparam FLAT = entry * MFB_WINDOW_SLOTS + slot;

        assign slot_valid[FLAT]   = e[BASE+MFB_EXTENT_VALID_BIT];
        assign slot_low_ok[FLAT]  = reach_low(time_x, e[BASE+MFB_EXTENT_LO_LSB+:RW]);
        assign slot_high_ok[FLAT] = reach_high(time_x, e[BASE+MFB_EXTENT_HI_LSB+:RW]);
        assign extent_link[slot]  = slot_valid[FLAT] && slot_low_ok[FLAT] && slot_high_ok[FLAT];
      end

      assign level_low_ok[entry] = {1'b0, level} + 1'b1 >= {1'b0, entry_level_lo};
      assign level_high_ok[entry] = {1'b0, level} <= {1'b0, entry_level_hi} + 1'b1;
      assign plain_link[entry] = match_valid[entry] && level_low_ok[entry] &&
          level_high_ok[entry] && |extent_link;
    end
  endgenerate

  // Forwarding of the pending update
  //
  // The entry that the pending candidate creates or extends is the union of the linked entries
  // and the candidate, slot by slot. A bound test against the union of extents is the OR of the
  // tests against its parts, so the terms above are gathered over the linked set instead of
  // waiting for the union. Both candidates are of the same trial, so the slots line up.
  wire [N-1:0] pending_set = match_pending_set;
  wire [MFB_LEVEL_W-1:0] first_level = match_level[MFB_LEVEL_W-1:0];
  wire [RW-1:0] first_time = match_time[RW-1:0];
  wire pend_level_low = ({1'b0, first_level} + 1'b1 >= {1'b0, match_pending_level}) ||
      |(pending_set & level_low_ok);
  wire pend_level_high = ({1'b0, first_level} <= {1'b0, match_pending_level} + 1'b1) ||
      |(pending_set & level_high_ok);
  wire [MFB_WINDOW_SLOTS-1:0] pend_extent_link;

  generate
    for (slot = 0; slot < MFB_WINDOW_SLOTS; slot = slot + 1) begin : g_pending
      wire [N-1:0] member_valid;
      wire [N-1:0] member_low;
      wire [N-1:0] member_high;
      wire own_low;
      wire own_high;

      for (entry = 0; entry < N; entry = entry + 1) begin : g_member
        localparam FLAT = entry * MFB_WINDOW_SLOTS + slot;
        assign member_valid[entry] = slot_valid[FLAT];
        assign member_low[entry]   = slot_low_ok[FLAT];
        assign member_high[entry]  = slot_high_ok[FLAT];
      end

      // the pending candidate itself sits in the middle slot
      if (slot == 1) begin : g_own
        assign own_low  = reach_low(first_time, match_pending_lo);
        assign own_high = reach_high(first_time, match_pending_hi);
      end else begin : g_none
        assign own_low  = 1'b0;
        assign own_high = 1'b0;
      end

      assign pend_extent_link[slot] = (own_low || |(pending_set & member_valid & member_low)) &&
          (own_high || |(pending_set & member_valid & member_high));
    end
  endgenerate

  // The link vector is only taken while the pending update commits. Its target is then either
  // the one linked entry left or a free entry, which nothing links plainly, so masking the linked
  // set is enough to keep the target's stale match out.
  wire pend_link = pend_level_low && pend_level_high && |pend_extent_link;
  wire [N-1:0] rest = match_pending_valid ? (plain_link & ~pending_set) : plain_link;

  assign match_link = rest | (match_target & {N{match_pending_valid && pend_link}});

  // First entry to fold
  //
  // This is the highest bit of the link vector. The forwarded link arrives last, so we find the
  // highest plain link on its own and only decide at the end whether the pending target lies
  // above it. The bits above the target come from flops and are ready long before.
  wire [N-1:0] rest_pick = highest_bit_tree(rest);
  wire target_pick = match_pending_valid && pend_link && !(|(rest & bits_above(match_target)));

  assign match_pick = target_pick ? match_target : rest_pick;

endmodule
