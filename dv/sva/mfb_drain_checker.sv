// Drain checks across units of the bank
module mfb_drain_checker (
    clk,
    rst_n,
    regs_idle,
    topk_group_count,
    topk_kept_count
);

  `include "mfb_defs.vh"

  localparam COUNT_W = $clog2(MFB_TOPK) + 1;

  input logic clk;
  input logic rst_n;
  input logic regs_idle;
  input logic [COUNT_W-1:0] topk_group_count;
  input logic [COUNT_W-1:0] topk_kept_count;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Top-K counts as idle while it holds clusters of an open set, so the flush must have sent
  // them all on by the time the block reports idle.
  a_idle_topk_empty :
  assert property ($rose(regs_idle) |-> topk_group_count == '0 && topk_kept_count == '0)
  else $error("idle raised while top-K still held clusters");

endmodule
