// Checker for the odd-even merge sorter
module mfb_oem_sort32_checker #(
    parameter int KEY_WIDTH  = 16,
    parameter int TAG_WIDTH  = 5,
    parameter int KEY_SIGNED = 0
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 sort_in_valid,
    input logic [32*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_in_data,
    input logic                                 sort_out_valid,
    input logic [32*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_out_data
);

  localparam int COUNT = 32;
  localparam int LATENCY = 15;

  `include "dv/sva/mfb_sort_props.svh"

  // Clocks since reset, so that $past never reaches into reset
  int settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 0;
    else if (settled < LATENCY) settled <= settled + 1;
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sort_out_valid));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == LATENCY |-> sort_out_valid == $past(sort_in_valid, LATENCY));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> !$isunknown(sort_out_data));

  a_ascending :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> prop_ascending(sort_out_data));

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_out_valid |-> prop_conserved($past(sort_in_data, LATENCY), sort_out_data));

  c_sorted_set :
  cover property (@(posedge clk) disable iff (!rst_n) sort_out_valid);

endmodule
