// Checker for the bitonic merger
module mfb_bitonic_merge_checker #(
    parameter int COUNT     = 16,
    parameter int KEY_WIDTH = 16,
    parameter int TAG_WIDTH = 5
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    merge_in_valid,
    input logic [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] merge_in_kept,
    input logic [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] merge_in_new,
    input logic                                    merge_out_valid,
    input logic [COUNT*(KEY_WIDTH+TAG_WIDTH)-1:0] merge_out_data
);

  localparam int KEY_SIGNED = 0;
  localparam int LATENCY = $clog2(COUNT) + 1;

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
    else in_flight <= {in_flight[LATENCY-3:0], merge_in_valid};
  end

  a_in_free :
  assert property (@(posedge clk) disable iff (!rst_n) merge_in_valid |-> in_flight == '0);

  a_kept_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_in_valid |-> prop_descending(merge_in_kept));

  a_new_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_in_valid |-> prop_descending(merge_in_new));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(merge_out_valid));

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == LATENCY |-> merge_out_valid == $past(merge_in_valid, LATENCY));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) merge_out_valid |-> !$isunknown(merge_out_data));

  a_descending :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid |-> prop_descending(merge_out_data));

  a_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid |->
      prop_top($past(merge_in_kept, LATENCY), $past(merge_in_new, LATENCY), merge_out_data));

  c_merged_set :
  cover property (@(posedge clk) disable iff (!rst_n) merge_out_valid);

endmodule
