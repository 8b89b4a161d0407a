// Bank swap handshake between the ingest and the register file
module mfb_regs_ctrl_checker (
    clk,
    rst_n,
    regs_bank_next,
    regs_swap_pending,
    ingest_bset_start,
    ingest_bset_bank,
    ingest_bank_next,
    sets_open_0,
    sets_open_1
);

  input logic clk;
  input logic rst_n;
  input logic regs_bank_next;
  input logic regs_swap_pending;
  input logic ingest_bset_start;
  input logic ingest_bset_bank;
  input logic ingest_bank_next;
  input logic [7:0] sets_open_0;
  input logic [7:0] sets_open_1;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Once a swap has settled every new set opens on the new bank
  a_no_old_set_after_swap :
  assert property (!regs_swap_pending && ingest_bset_start |-> ingest_bset_bank == regs_bank_next)
  else $error("block set opened on the old bank after the swap settled");

  // A swap settles only once the ingest shows the new bank and the old bank has no set open
  a_swap_waits_for_ingest :
  assert property ($fell(regs_swap_pending) |->
                   ingest_bank_next == regs_bank_next &&
                   (regs_bank_next ? sets_open_0 : sets_open_1) == 8'd0)
  else $error("swap settled before the ingest showed the new bank or with an old set open");

  // Every set that was reported also sends its list, so the counts never wrap
  a_sets_bounded :
  assert property (sets_open_0 != 8'hFF && sets_open_1 != 8'hFF)
  else $error("open block sets of one bank out of range");

  c_swap_settles_under_traffic :
  cover property ($fell(regs_swap_pending) && (sets_open_0 != 0 || sets_open_1 != 0));

endmodule
