// Bank swap handshake between the ingest and the register file, and the coincidence drain
module mfb_regs_ctrl_checker (
    clk,
    rst_n,
    regs_bank_next,
    regs_swap_pending,
    ingest_bset_start,
    ingest_bset_bank,
    ingest_bank_next,
    sets_open_0,
    sets_open_1,
    regs_idle,
    regs_flush,
    regs_coin_drain,
    ingest_idle,
    ctx_idle,
    dec_idle,
    norm_idle,
    clus_idle,
    topk_idle,
    coin_idle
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
  input logic regs_idle;
  input logic regs_flush;
  input logic regs_coin_drain;
  input logic ingest_idle;
  input logic ctx_idle;
  input logic dec_idle;
  input logic norm_idle;
  input logic clus_idle;
  input logic topk_idle;
  input logic coin_idle;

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

  // The coincidence stage is told to drain only once every unit ahead of it has been idle for
  // four clocks, and it keeps the drain until the block is idle. The drain follows the fourth
  // idle clock by one clock, so the window ends two samples back.
  logic ahead_idle;
  assign ahead_idle = ingest_idle && ctx_idle && dec_idle && norm_idle && clus_idle && topk_idle;

  a_coin_drain_after_ahead_idle :
  assert property ($rose(regs_coin_drain) |->
                   $past(ahead_idle, 2) && $past(ahead_idle, 3) && $past(ahead_idle, 4) &&
                   $past(ahead_idle, 5))
  else $error("coincidence drain raised before the units ahead of it settled");

  a_coin_drain_held_until_idle :
  assert property ($fell(regs_coin_drain) |-> regs_idle)
  else $error("coincidence drain dropped before idle");

  a_coin_drain_never_idle :
  assert property (regs_coin_drain |-> !regs_idle)
  else $error("coincidence drain raised while idle");

  // Lists that arrive after the flush has started are judged right after their own passes
  a_flush_after_coin_drain :
  assert property ($rose(regs_flush) |-> regs_coin_drain)
  else $error("flush raised before the coincidence drain");

  a_idle_after_coin_empty :
  assert property ($rose(regs_idle) |-> $past(coin_idle))
  else $error("idle raised while the coincidence stage still held lists");

  c_coin_drain :
  cover property ($rose(regs_coin_drain));

  c_swap_settles_under_traffic :
  cover property ($fell(regs_swap_pending) && (sets_open_0 != 0 || sets_open_1 != 0));

endmodule
