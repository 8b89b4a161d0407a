// FDMT merge level checks: buffer halves, ring banks and slots, the read walk's credits
module mfb_fdmt_tree_merge_checker (
    clk,
    rst_n,
    src_spec_beam,
    src_spec_index,
    half_full,
    half_issued,
    half_beam,
    half_index,
    w_half,
    w_take,
    w_hold,
    w_lower_we,
    w_upper_keep,
    w_pair_s1,
    w_pair_s3,
    w_bank_s3,
    g_valid,
    g_half,
    band_load,
    plan_first,
    issue,
    c_valid,
    c_half,
    r_valid,
    r_half,
    r_lower_ok,
    r_upper_ok,
    r_bank,
    d_valid,
    credit,
    out_count,
    merge_row_valid,
    out_half,
    head_half,
    merge_plan_err
);

  `include "mfb_fdmt_defs.vh"

  parameter int LEVEL = 1;

  localparam int BW = FDMT_BEAM_W;
  localparam int SLOTS = FDMT_SHIFT_CAP[16*LEVEL+:16];
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int OUT_DEPTH = 8;

  input logic clk;
  input logic rst_n;
  input logic [BW-1:0] src_spec_beam;
  input logic [63:0] src_spec_index;
  input logic [1:0] half_full;
  input logic [1:0] half_issued;
  input logic [BW-1:0] half_beam[0:1];
  input logic [63:0] half_index[0:1];
  input logic w_half;
  input logic w_take;
  input logic w_hold;
  input logic w_lower_we;
  input logic w_upper_keep;
  input logic w_pair_s1;
  input logic w_pair_s3;
  input logic w_bank_s3;
  input logic g_valid;
  input logic g_half;
  input logic band_load;
  input logic plan_first;
  input logic issue;
  input logic c_valid;
  input logic c_half;
  input logic r_valid;
  input logic r_half;
  input logic r_lower_ok;
  input logic r_upper_ok;
  input logic r_bank;
  input logic d_valid;
  input logic [3:0] credit;
  input logic [3:0] out_count;
  input logic merge_row_valid;
  input logic out_half;
  input logic head_half;
  input logic merge_plan_err;

  // Nothing is checked until a first reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Halves: written while empty, read while full, issued only once full
  assert property (w_take |-> !half_full[w_half])
  else $error("level %0d row written into a full half", LEVEL);

  assert property ((half_issued & ~half_full) == 2'b00)
  else $error("level %0d half issued without being full", LEVEL);

  assert property (g_valid |-> half_full[g_half])
  else $error("level %0d read walk on a half that is not full", LEVEL);

  assert property (r_valid |-> half_full[r_half])
  else $error("level %0d operand read from a half that is not full", LEVEL);

  // The buffer address is picked by the read alone, so a write in the same clock would land at
  // the read's address.
  assert property (!(w_lower_we && r_lower_ok && w_half == r_half))
  else $error("level %0d buffer half written and read in one clock", LEVEL);

  // Ring banks: a word write never meets an operand read of its bank
  assert property (!(w_pair_s3 && r_upper_ok && w_bank_s3 == r_bank))
  else $error("level %0d ring bank %0d written and read in one clock", LEVEL, r_bank);

  // A beam's ring slot that the read side may still need is never written: while the half being
  // read holds the same beam, the write side's spectrum sits in the slot just above it
  wire other = !w_half;
  wire [SLOT_W-1:0] slot_step = src_spec_index[SLOT_W-1:0] - half_index[other][SLOT_W-1:0];

  assert property (w_upper_keep && half_full[other] && half_beam[other] == src_spec_beam |->
                   slot_step == SLOT_W'(1))
  else $error("level %0d ring slot %0d written while slot %0d of beam %0d is read", LEVEL,
              src_spec_index[SLOT_W-1:0], half_index[other][SLOT_W-1:0], src_spec_beam);

  // Read walk: a spectrum starts only when the last one has been walked, and credits cover every
  // row between the walk and the output queue
  assert property (band_load && plan_first |-> !g_valid)
  else $error("level %0d spectrum started inside another", LEVEL);

  assert property (int'(credit) + int'(c_valid) + int'(r_valid) + int'(d_valid) + int'(out_count) == OUT_DEPTH)
  else $error("level %0d credits %0d do not match the rows in flight", LEVEL, credit);

  // The registered descriptor is read from the half that the head row belongs to
  assert property (merge_row_valid |-> head_half == out_half)
  else $error("level %0d head row of half %0d with the descriptor of half %0d", LEVEL, out_half, head_half);

  cover property (w_hold);
  cover property (w_pair_s1 && g_valid && !issue && credit != 0);
  cover property (merge_plan_err);

endmodule
