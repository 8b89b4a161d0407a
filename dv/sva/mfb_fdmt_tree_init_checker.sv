// FDMT initialization checks: the history RAM's single port and the channel order
module mfb_fdmt_tree_init_checker (
    clk,
    rst_n,
    in_ch_valid,
    in_ch_ready,
    in_ch_first,
    in_ch_last,
    take,
    rows_history,
    hist_write,
    channel,
    plan_first,
    plan_last,
    c_valid,
    e_valid,
    out_count
);

  `include "mfb_fdmt_defs.vh"

  localparam int CW = FDMT_CHANNEL_W;

  input logic clk;
  input logic rst_n;
  input logic in_ch_valid;
  input logic in_ch_ready;
  input logic in_ch_first;
  input logic in_ch_last;
  input logic take;
  input logic rows_history;
  input logic hist_write;
  input logic [CW-1:0] channel;
  input logic plan_first;
  input logic plan_last;
  input logic c_valid;
  input logic e_valid;
  input logic [2:0] out_count;

  // Nothing is checked until a first reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  assert property (!(take && rows_history && hist_write))
  else $error("history read and written in one clock");

  assert property (take == (in_ch_valid && in_ch_ready))
  else $error("channel taken without its handshake");

  // The plan's row counts follow the input's channel order
  assert property (take |-> in_ch_first == (channel == '0 || in_ch_first) && plan_first == in_ch_first &&
                   plan_last == in_ch_last)
  else $error("channel %0d taken against the plan's entry order", channel);

  assert property (take && !in_ch_first |-> channel != '0)
  else $error("channel 0 taken without the first mark");

  assert property (out_count <= 4)
  else $error("initialization queue holds %0d rows", out_count);

  cover property (hist_write && in_ch_valid && !in_ch_ready);
  cover property (c_valid && e_valid && !take);

endmodule
