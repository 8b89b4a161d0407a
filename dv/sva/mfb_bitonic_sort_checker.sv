// Checker for the bitonic sorter
module mfb_bitonic_sort_checker #(
    parameter int COUNT     = 16,
    parameter int KEY_WIDTH = 16,
    parameter int TAG_WIDTH = 5
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    sort_in_valid,
    input logic [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_in_data,
    input logic                                    sort_out_valid,
    input logic [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] sort_out_data
);

  localparam int KEY_SIGNED = 0;
  localparam int LATENCY = $clog2(COUNT) * ($clog2(COUNT) + 1) / 2;

  `include "dv/sva/mfb_sort_props.svh"

  // Clocks since reset, so that $past never reaches into reset
  int settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 0;
    else if (settled < LATENCY) settled <= settled + 1;
  end

  // Sets entered in the last LATENCY - 1 clocks, which still hold the network
  logic [LATENCY-2:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= '0;
    else in_flight <= {in_flight[LATENCY-3:0], sort_in_valid};
  end

  a_in_free :
  assert property (@(posedge clk) disable iff (!rst_n) sort_in_valid |-> in_flight == '0);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sort_out_valid));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == LATENCY |-> sort_out_valid == $past(sort_in_valid, LATENCY));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> !$isunknown(sort_out_data));

  a_descending :
  assert property (@(posedge clk) disable iff (!rst_n) sort_out_valid |-> prop_descending(sort_out_data));

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_out_valid |-> prop_conserved($past(sort_in_data, LATENCY), sort_out_data));

  c_sorted_set :
  cover property (@(posedge clk) disable iff (!rst_n) sort_out_valid);

endmodule
