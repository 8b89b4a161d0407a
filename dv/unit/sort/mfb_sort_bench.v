// Sorting networks at the widths the units use, side by side for one testbench
module mfb_sort_bench (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                oem_in_valid,
    input  wire [32*21-1:0]    oem_in_data,
    output wire                oem_out_valid,
    output wire [32*21-1:0]    oem_out_data,
    input  wire                sort4_in_valid,
    input  wire [4*24-1:0]     sort4_in_data,
    output wire                sort4_out_valid,
    output wire [4*24-1:0]     sort4_out_data,
    input  wire                sort16_in_valid,
    input  wire [16*24-1:0]    sort16_in_data,
    output wire                sort16_out_valid,
    output wire [16*24-1:0]    sort16_out_data,
    input  wire                merge4_in_valid,
    input  wire [4*24-1:0]     merge4_in_kept,
    input  wire [4*24-1:0]     merge4_in_new,
    output wire                merge4_out_valid,
    output wire [4*24-1:0]     merge4_out_data,
    input  wire                merge16_in_valid,
    input  wire [16*24-1:0]    merge16_in_kept,
    input  wire [16*24-1:0]    merge16_in_new,
    output wire                merge16_out_valid,
    output wire [16*24-1:0]    merge16_out_data
);

  mfb_oem_sort32 #(
      .KEY_WIDTH (16),
      .TAG_WIDTH (5),
      .KEY_SIGNED(1)
  ) u_oem (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (oem_in_valid),
      .sort_in_data  (oem_in_data),
      .sort_out_valid(oem_out_valid),
      .sort_out_data (oem_out_data)
  );

  mfb_bitonic_sort #(
      .COUNT    (4),
      .KEY_WIDTH(20),
      .TAG_WIDTH(4)
  ) u_sort4 (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (sort4_in_valid),
      .sort_in_data  (sort4_in_data),
      .sort_out_valid(sort4_out_valid),
      .sort_out_data (sort4_out_data)
  );

  mfb_bitonic_sort #(
      .COUNT    (16),
      .KEY_WIDTH(19),
      .TAG_WIDTH(5)
  ) u_sort16 (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (sort16_in_valid),
      .sort_in_data  (sort16_in_data),
      .sort_out_valid(sort16_out_valid),
      .sort_out_data (sort16_out_data)
  );

  mfb_bitonic_merge #(
      .COUNT    (4),
      .KEY_WIDTH(20),
      .TAG_WIDTH(4)
  ) u_merge4 (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_in_valid (merge4_in_valid),
      .merge_in_kept  (merge4_in_kept),
      .merge_in_new   (merge4_in_new),
      .merge_out_valid(merge4_out_valid),
      .merge_out_data (merge4_out_data)
  );

  mfb_bitonic_merge #(
      .COUNT    (16),
      .KEY_WIDTH(19),
      .TAG_WIDTH(5)
  ) u_merge16 (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_in_valid (merge16_in_valid),
      .merge_in_kept  (merge16_in_kept),
      .merge_in_new   (merge16_in_new),
      .merge_out_valid(merge16_out_valid),
      .merge_out_data (merge16_out_data)
  );

endmodule
