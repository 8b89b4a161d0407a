// Median and sigma of a level's 32 clipped samples
//
// Each set goes through the shared odd-even merge sorter twice. The first pass gives the median,
// the distances of the sorted values from it are the second pass, and its middle gives the MAD
// and sigma. The sorted first pass lies below the median in its lower half and above it in the
// upper half, so the distances need no absolute value. A second pass waits one clock in a hold
// register when it meets a new first pass at the sorter input.
module mfb_norm_stats (
    clk,
    rst_n,
    stats_in_valid,
    stats_in_bank,
    stats_in_level,
    stats_in_data,
    stats_out_valid,
    stats_out_bank,
    stats_out_level,
    stats_out_median,
    stats_out_sigma,
    stats_busy
);

  `include "mfb_defs.vh"

  parameter X_W = MFB_LSAMP_W + MFB_STAT_FRAC;

  localparam KEY_W = X_W + 1;
  localparam COUNT = MFB_STRIDED;
  localparam ELEM_W = KEY_W + 1;
  localparam SORT_LATENCY = 15;
  localparam META_W = 1 + 1 + MFB_LEVEL_W;
  localparam SLOT_SPACE = 2 << MFB_LEVEL_W;

  input wire clk;
  input wire rst_n;
  input wire stats_in_valid;
  input wire stats_in_bank;
  input wire [MFB_LEVEL_W-1:0] stats_in_level;
  input wire [COUNT*X_W-1:0] stats_in_data;
  output reg stats_out_valid;
  output reg stats_out_bank;
  output reg [MFB_LEVEL_W-1:0] stats_out_level;
  output reg [X_W-1:0] stats_out_median;
  output reg [X_W:0] stats_out_sigma;
  output wire stats_busy;

  // Sorter input and the metadata beside it
  reg sort_in_valid;
  reg [COUNT*ELEM_W-1:0] sort_in_data;
  reg [META_W-1:0] sort_in_meta;
  wire sort_out_valid;
  wire [COUNT*ELEM_W-1:0] sort_out_data;
  reg [SORT_LATENCY*META_W-1:0] sort_meta_pipe;
  reg [SORT_LATENCY-1:0] sort_busy_pipe;
  wire [META_W-1:0] sort_out_meta = sort_meta_pipe[(SORT_LATENCY-1)*META_W+:META_W];
  wire sort_out_second = sort_out_meta[META_W-1];
  wire sort_out_bank = sort_out_meta[META_W-2];
  wire [MFB_LEVEL_W-1:0] sort_out_level = sort_out_meta[MFB_LEVEL_W-1:0];

  // Second pass hold register
  reg hold_valid;
  reg hold_bank;
  reg [MFB_LEVEL_W-1:0] hold_level;
  reg [COUNT*X_W-1:0] hold_data;

  // Median stage
  reg median_valid_d1;
  reg median_bank_d1;
  reg [MFB_LEVEL_W-1:0] median_level_d1;
  reg [X_W-1:0] median_d1;
  reg [COUNT*KEY_W-1:0] sorted_d1;

  // Distance stage
  reg dist_valid_d2;
  reg dist_bank_d2;
  reg [MFB_LEVEL_W-1:0] dist_level_d2;
  reg [COUNT*X_W-1:0] dist_d2;

  // MAD and sigma stages
  reg mad_valid_f1;
  reg mad_bank_f1;
  reg [MFB_LEVEL_W-1:0] mad_level_f1;
  reg [X_W-1:0] mad_f1;
  reg [X_W-1:0] median_store[0:SLOT_SPACE-1];

  integer elem;

  // Sorter input: a first pass always goes at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_in_valid <= 1'b0;
      sort_busy_pipe <= {SORT_LATENCY{1'b0}};
      hold_valid <= 1'b0;
    end else begin
      sort_in_valid  <= stats_in_valid || hold_valid;
      sort_busy_pipe <= {sort_busy_pipe[SORT_LATENCY-2:0], sort_in_valid};
      if (dist_valid_d2) begin
        hold_valid <= 1'b1;
      end else if (!stats_in_valid) begin
        hold_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (stats_in_valid) begin
      for (elem = 0; elem < COUNT; elem = elem + 1) begin
        sort_in_data[elem*ELEM_W+:ELEM_W] <= {
          stats_in_data[elem*X_W+X_W-1], stats_in_data[elem*X_W+:X_W], 1'b0
        };
      end
      sort_in_meta <= {1'b0, stats_in_bank, stats_in_level};
    end else begin
      for (elem = 0; elem < COUNT; elem = elem + 1) begin
        sort_in_data[elem*ELEM_W+:ELEM_W] <= {1'b0, hold_data[elem*X_W+:X_W], 1'b0};
      end
      sort_in_meta <= {1'b1, hold_bank, hold_level};
    end

    if (dist_valid_d2) begin
      hold_bank  <= dist_bank_d2;
      hold_level <= dist_level_d2;
      hold_data  <= dist_d2;
    end

    sort_meta_pipe <= {sort_meta_pipe[(SORT_LATENCY-1)*META_W-1:0], sort_in_meta};
  end

  mfb_oem_sort32 #(
      .KEY_WIDTH (KEY_W),
      .TAG_WIDTH (1),
      .KEY_SIGNED(1)
  ) u_sort (
      .clk           (clk),
      .rst_n         (rst_n),
      .sort_in_valid (sort_in_valid),
      .sort_in_data  (sort_in_data),
      .sort_out_valid(sort_out_valid),
      .sort_out_data (sort_out_data)
  );

  // Middle pair of the sorted set
  wire [KEY_W-1:0] sort_low_mid = sort_out_data[(COUNT/2-1)*ELEM_W+1+:KEY_W];
  wire [KEY_W-1:0] sort_high_mid = sort_out_data[(COUNT/2)*ELEM_W+1+:KEY_W];
  // Halving drops the low bit, and the median fits the sample width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [KEY_W:0] sort_mid_sum = {sort_low_mid[KEY_W-1], sort_low_mid} +
      {sort_high_mid[KEY_W-1], sort_high_mid};
  /* verilator lint_on UNUSEDSIGNAL */

  // First pass: median, then distances from it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      median_valid_d1 <= 1'b0;
      dist_valid_d2   <= 1'b0;
    end else begin
      median_valid_d1 <= sort_out_valid && !sort_out_second;
      dist_valid_d2   <= median_valid_d1;
    end
  end

  always @(posedge clk) begin
    median_bank_d1 <= sort_out_bank;
    median_level_d1 <= sort_out_level;
    median_d1 <= sort_mid_sum[X_W:1];
    for (elem = 0; elem < COUNT; elem = elem + 1) begin
      sorted_d1[elem*KEY_W+:KEY_W] <= sort_out_data[elem*ELEM_W+1+:KEY_W];
    end

    if (median_valid_d1) begin
      median_store[{median_level_d1, median_bank_d1}] <= median_d1;
    end

    dist_bank_d2  <= median_bank_d1;
    dist_level_d2 <= median_level_d1;
    for (elem = 0; elem < COUNT; elem = elem + 1) begin
      if (elem < COUNT / 2) begin
        dist_d2[elem*X_W+:X_W] <= median_d1 - sorted_d1[elem*KEY_W+:X_W];
      end else begin
        dist_d2[elem*X_W+:X_W] <= sorted_d1[elem*KEY_W+:X_W] - median_d1;
      end
    end
  end

  // Second pass: MAD, then sigma
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mad_valid_f1 <= 1'b0;
      stats_out_valid <= 1'b0;
    end else begin
      mad_valid_f1 <= sort_out_valid && sort_out_second;
      stats_out_valid <= mad_valid_f1;
    end
  end

  // Halving and the 1518/1024 scale drop the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [X_W:0] sort_mad_sum = {1'b0, sort_low_mid[X_W-1:0]} + {1'b0, sort_high_mid[X_W-1:0]};
  wire [X_W+MFB_MAD_SCALE_SHIFT:0] mad_scaled = mad_f1 * MFB_MAD_SCALE;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    mad_bank_f1 <= sort_out_bank;
    mad_level_f1 <= sort_out_level;
    mad_f1 <= sort_mad_sum[X_W:1];

    stats_out_bank <= mad_bank_f1;
    stats_out_level <= mad_level_f1;
    stats_out_median <= median_store[{mad_level_f1, mad_bank_f1}];
    stats_out_sigma <= mad_scaled[X_W+MFB_MAD_SCALE_SHIFT:MFB_MAD_SCALE_SHIFT];
  end

  assign stats_busy = sort_in_valid || hold_valid || (|sort_busy_pipe) || median_valid_d1 ||
      dist_valid_d2 || mad_valid_f1 || stats_out_valid;

endmodule
