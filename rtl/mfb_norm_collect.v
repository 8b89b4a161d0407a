// Strided sample collection of the normalizer
//
// Every level keeps its 32 strided samples with their clip flags, the counts of samples beyond
// each limit and the limits themselves, all in flops because a complete level is read at once.
// The clip limits are the loaded baseline plus or minus k times the loaded sigma, with k from the
// series' threshold bank, and each sample is stored with its flags three clocks after its slot.
module mfb_norm_collect (
    clk,
    rst_n,
    scale_valid_s1,
    scale_bank_s1,
    scale_level_s1,
    scale_pos_s1,
    collect_x_s1,
    collect_baseline_s1,
    collect_sigma_s1,
    collect_clipk_s1,
    collect_valid_s4,
    collect_bank_s4,
    collect_level_s4,
    collect_index_s4,
    collect_busy,
    launch_level_s5,
    launch_x_s5,
    launch_above_s5,
    launch_below_s5,
    launch_count_above_s5,
    launch_count_below_s5,
    launch_low_s5,
    launch_high_s5
);

  `include "mfb_defs.vh"

  localparam X_W = MFB_LSAMP_W + MFB_STAT_FRAC;
  localparam SPREAD_W = MFB_STAT_W + MFB_CLIPK_W;
  localparam LIMIT_W = SPREAD_W + 1;
  localparam LOG_BLOCK = $clog2(MFB_BLOCK);
  localparam LOG_STRIDED = $clog2(MFB_STRIDED);
  localparam integer STRIDE_TOP_INT = LOG_BLOCK - LOG_STRIDED;
  localparam [MFB_LEVEL_W-1:0] STRIDE_TOP = STRIDE_TOP_INT[MFB_LEVEL_W-1:0];
  localparam INDEX_W = LOG_STRIDED;
  localparam COUNT_W = LOG_STRIDED + 1;

  input wire clk;
  input wire rst_n;

  // slots and their series statistics
  input wire scale_valid_s1;
  input wire scale_bank_s1;
  input wire [MFB_LEVEL_W-1:0] scale_level_s1;
  input wire [MFB_POS_W-1:0] scale_pos_s1;
  input wire [X_W-1:0] collect_x_s1;
  input wire [MFB_STAT_W-1:0] collect_baseline_s1;
  input wire [MFB_STAT_W-1:0] collect_sigma_s1;
  input wire [MFB_CLIPK_W-1:0] collect_clipk_s1;

  // stored sample
  output reg collect_valid_s4;
  output reg collect_bank_s4;
  output reg [MFB_LEVEL_W-1:0] collect_level_s4;
  output reg [INDEX_W-1:0] collect_index_s4;
  output wire collect_busy;

  // level read
  input wire [MFB_LEVEL_W-1:0] launch_level_s5;
  output reg [MFB_STRIDED*X_W-1:0] launch_x_s5;
  output reg [MFB_STRIDED-1:0] launch_above_s5;
  output reg [MFB_STRIDED-1:0] launch_below_s5;
  output reg [COUNT_W-1:0] launch_count_above_s5;
  output reg [COUNT_W-1:0] launch_count_below_s5;
  output reg [X_W-1:0] launch_low_s5;
  output reg [X_W-1:0] launch_high_s5;

  integer slot;

  // Position test, clip limits, flags
  wire [MFB_LEVEL_W-1:0] collect_shift_s1 = STRIDE_TOP - scale_level_s1;
  wire [MFB_POS_W-1:0] collect_mask_s1 = ~({MFB_POS_W{1'b1}} << collect_shift_s1);
  // The shifted position is below 32 at every level
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MFB_POS_W-1:0] collect_index_s1 = scale_pos_s1 >> collect_shift_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg collect_valid_s2;
  reg collect_bank_s2;
  reg [MFB_LEVEL_W-1:0] collect_level_s2;
  reg [INDEX_W-1:0] collect_index_s2;
  reg signed [X_W-1:0] collect_x_s2;
  reg signed [MFB_STAT_W-1:0] collect_baseline_s2;
  reg [SPREAD_W-1:0] collect_pair_low_s2;
  reg [SPREAD_W-1:0] collect_pair_high_s2;

  reg collect_valid_s3;
  reg collect_bank_s3;
  reg [MFB_LEVEL_W-1:0] collect_level_s3;
  reg [INDEX_W-1:0] collect_index_s3;
  reg signed [X_W-1:0] collect_x_s3;
  reg signed [MFB_STAT_W-1:0] collect_baseline_s3;
  reg [SPREAD_W-1:0] collect_spread_s3;

  // k times sigma is the sum of sigma shifted by each set bit of k, added in pairs
  wire [SPREAD_W-1:0] collect_sigma_wide_s1 = {{(SPREAD_W - MFB_STAT_W) {1'b0}}, collect_sigma_s1};
  wire signed [LIMIT_W-1:0] collect_spread_wide_s3 = {
    {(LIMIT_W - SPREAD_W) {1'b0}}, collect_spread_s3
  };
  wire signed [LIMIT_W-1:0] collect_baseline_wide_s3 = {
    {(LIMIT_W - MFB_STAT_W) {collect_baseline_s3[MFB_STAT_W-1]}}, collect_baseline_s3
  };

  reg signed [X_W-1:0] collect_x_s4;
  reg signed [LIMIT_W-1:0] collect_low_s4;
  reg signed [LIMIT_W-1:0] collect_high_s4;

  wire signed [LIMIT_W-1:0] collect_x_wide_s4 = {
    {(LIMIT_W - X_W) {collect_x_s4[X_W-1]}}, collect_x_s4
  };
  wire collect_above_s4 = collect_x_wide_s4 > collect_high_s4;
  wire collect_below_s4 = collect_x_wide_s4 < collect_low_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid_s2 <= 1'b0;
      collect_valid_s3 <= 1'b0;
      collect_valid_s4 <= 1'b0;
    end else begin
      collect_valid_s2 <= scale_valid_s1 && ((scale_pos_s1 & collect_mask_s1) == 0);
      collect_valid_s3 <= collect_valid_s2;
      collect_valid_s4 <= collect_valid_s3;
    end
  end

  always @(posedge clk) begin
    collect_bank_s2 <= scale_bank_s1;
    collect_level_s2 <= scale_level_s1;
    collect_index_s2 <= collect_index_s1[INDEX_W-1:0];
    collect_x_s2 <= collect_x_s1;
    collect_baseline_s2 <= collect_baseline_s1;
    collect_pair_low_s2 <= (collect_clipk_s1[0] ? collect_sigma_wide_s1 : {SPREAD_W{1'b0}}) +
        (collect_clipk_s1[1] ? collect_sigma_wide_s1 << 1 : {SPREAD_W{1'b0}});
    collect_pair_high_s2 <= (collect_clipk_s1[2] ? collect_sigma_wide_s1 << 2 : {SPREAD_W{1'b0}}) +
        (collect_clipk_s1[3] ? collect_sigma_wide_s1 << 3 : {SPREAD_W{1'b0}});

    // k times sigma
    collect_bank_s3 <= collect_bank_s2;
    collect_level_s3 <= collect_level_s2;
    collect_index_s3 <= collect_index_s2;
    collect_x_s3 <= collect_x_s2;
    collect_baseline_s3 <= collect_baseline_s2;
    collect_spread_s3 <= collect_pair_low_s2 + collect_pair_high_s2;

    // Limits
    collect_bank_s4 <= collect_bank_s3;
    collect_level_s4 <= collect_level_s3;
    collect_index_s4 <= collect_index_s3;
    collect_x_s4 <= collect_x_s3;
    collect_low_s4 <= collect_baseline_wide_s3 - collect_spread_wide_s3;
    collect_high_s4 <= collect_baseline_wide_s3 + collect_spread_wide_s3;
  end

  assign collect_busy = collect_valid_s2 || collect_valid_s3 || collect_valid_s4;

  // Per-level collection buffers
  wire [MFB_LEVELS*MFB_STRIDED*X_W-1:0] level_x;
  wire [MFB_LEVELS*MFB_STRIDED-1:0] level_above;
  wire [MFB_LEVELS*MFB_STRIDED-1:0] level_below;
  wire [MFB_LEVELS*COUNT_W-1:0] level_count_above;
  wire [MFB_LEVELS*COUNT_W-1:0] level_count_below;
  wire [MFB_LEVELS*X_W-1:0] level_low;
  wire [MFB_LEVELS*X_W-1:0] level_high;

  // Store the sample and its flags
  genvar level_index;
  generate
    for (level_index = 0; level_index < MFB_LEVELS; level_index = level_index + 1) begin : g_level
      reg [MFB_STRIDED*X_W-1:0] samples;
      reg [MFB_STRIDED-1:0] above;
      reg [MFB_STRIDED-1:0] below;
      reg [COUNT_W-1:0] count_above;
      reg [COUNT_W-1:0] count_below;
      reg [X_W-1:0] low;
      reg [X_W-1:0] high;

      always @(posedge clk) begin
        if (collect_valid_s4 && (collect_level_s4 == level_index)) begin
          samples[collect_index_s4*X_W+:X_W] <= collect_x_s4;
          above[collect_index_s4] <= collect_above_s4;
          below[collect_index_s4] <= collect_below_s4;
          low <= collect_low_s4[X_W-1:0];
          high <= collect_high_s4[X_W-1:0];
          if (collect_index_s4 == 0) begin
            count_above <= {{(COUNT_W - 1) {1'b0}}, collect_above_s4};
            count_below <= {{(COUNT_W - 1) {1'b0}}, collect_below_s4};
          end else begin
            count_above <= count_above + collect_above_s4;
            count_below <= count_below + collect_below_s4;
          end
        end
      end

      assign level_x[level_index*MFB_STRIDED*X_W+:MFB_STRIDED*X_W] = samples;
      assign level_above[level_index*MFB_STRIDED+:MFB_STRIDED] = above;
      assign level_below[level_index*MFB_STRIDED+:MFB_STRIDED] = below;
      assign level_count_above[level_index*COUNT_W+:COUNT_W] = count_above;
      assign level_count_below[level_index*COUNT_W+:COUNT_W] = count_below;
      assign level_low[level_index*X_W+:X_W] = low;
      assign level_high[level_index*X_W+:X_W] = high;
    end
  endgenerate

  // Read a complete level
  always @(*) begin
    launch_x_s5 = level_x[0+:MFB_STRIDED*X_W];
    launch_above_s5 = level_above[0+:MFB_STRIDED];
    launch_below_s5 = level_below[0+:MFB_STRIDED];
    launch_count_above_s5 = level_count_above[0+:COUNT_W];
    launch_count_below_s5 = level_count_below[0+:COUNT_W];
    launch_low_s5 = level_low[0+:X_W];
    launch_high_s5 = level_high[0+:X_W];
    for (slot = 1; slot < MFB_LEVELS; slot = slot + 1) begin
      if (launch_level_s5 == slot[MFB_LEVEL_W-1:0]) begin
        launch_x_s5 = level_x[slot*MFB_STRIDED*X_W+:MFB_STRIDED*X_W];
        launch_above_s5 = level_above[slot*MFB_STRIDED+:MFB_STRIDED];
        launch_below_s5 = level_below[slot*MFB_STRIDED+:MFB_STRIDED];
        launch_count_above_s5 = level_count_above[slot*COUNT_W+:COUNT_W];
        launch_count_below_s5 = level_count_below[slot*COUNT_W+:COUNT_W];
        launch_low_s5 = level_low[slot*X_W+:X_W];
        launch_high_s5 = level_high[slot*X_W+:X_W];
      end
    end
  end

endmodule
