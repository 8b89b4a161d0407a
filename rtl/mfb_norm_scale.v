// Scaling pipeline of the normalizer
//
// A level sample minus its series' baseline is multiplied by the reciprocal sigma and rounded
// down to the normalized width with saturation, seven clocks after the slot arrives. The
// statistics are looked up by the caller in the slot's own clock and registered here, so the
// offset stage starts from flops. The first stage also passes the slot and its statistics to
// the strided collection.
module mfb_norm_scale (
    clk,
    rst_n,
    dec_slot_valid,
    dec_slot_level,
    dec_slot_pos,
    dec_slot_first,
    dec_slot_last,
    dec_slot_bank,
    dec_slot_desc,
    dec_slot_short,
    dec_slot_pad,
    dec_slot_data,
    scale_baseline_s0,
    scale_sigma_s0,
    scale_recip_s0,
    scale_seed_s1,
    scale_valid_s1,
    scale_level_s1,
    scale_pos_s1,
    scale_bank_s1,
    scale_x_s1,
    scale_baseline_s1,
    scale_sigma_s1,
    scale_busy,
    norm_slot_valid,
    norm_slot_level,
    norm_slot_pos,
    norm_slot_first,
    norm_slot_last,
    norm_slot_bank,
    norm_slot_desc,
    norm_slot_short,
    norm_slot_data
);

  `include "mfb_defs.vh"

  localparam X_W = MFB_LSAMP_W + MFB_STAT_FRAC;
  localparam DIFF_W = MFB_STAT_W + 1;
  localparam PROD_W = DIFF_W + MFB_RECIP_W + 1;
  localparam RECIP_PART_W = 9;
  localparam PART_W = DIFF_W + RECIP_PART_W + 1;
  localparam RECIP_TOP_W = MFB_RECIP_W - 2 * RECIP_PART_W;
  localparam TOP_W = DIFF_W + RECIP_TOP_W + 1;
  localparam DIFF_SPLIT = 17;
  localparam DIFF_HIGH_W = DIFF_W - DIFF_SPLIT;
  localparam LOW_PROD_W = DIFF_SPLIT + RECIP_PART_W + 2;
  localparam LOW_TOP_W = DIFF_SPLIT + RECIP_TOP_W + 2;
  localparam HIGH_PROD_W = DIFF_HIGH_W + RECIP_PART_W + 1;
  localparam HIGH_TOP_W = DIFF_HIGH_W + RECIP_TOP_W + 1;
  localparam SCALE_SIDE_W = MFB_LEVEL_W + MFB_POS_W + 4 + MFB_DESC_W + 1;
  localparam SCALE_FRAC = 16;
  localparam SCALE_SPLIT = 34;
  localparam UPPER_W = PROD_W - SCALE_SPLIT;
  localparam LOWER_W = SCALE_SPLIT + 1 - SCALE_FRAC;

  input wire clk;
  input wire rst_n;

  // slot and the statistics of its level and bank
  input wire dec_slot_valid;
  input wire [MFB_LEVEL_W-1:0] dec_slot_level;
  input wire [MFB_POS_W-1:0] dec_slot_pos;
  input wire dec_slot_first;
  input wire dec_slot_last;
  input wire dec_slot_bank;
  input wire [MFB_DESC_W-1:0] dec_slot_desc;
  input wire dec_slot_short;
  input wire dec_slot_pad;
  input wire [MFB_LSAMP_W-1:0] dec_slot_data;
  input wire [MFB_STAT_W-1:0] scale_baseline_s0;
  input wire [MFB_STAT_W-1:0] scale_sigma_s0;
  input wire [MFB_RECIP_W-1:0] scale_recip_s0;
  input wire scale_seed_s1;

  // first stage, for the collection
  output reg scale_valid_s1;
  output reg [MFB_LEVEL_W-1:0] scale_level_s1;
  output reg [MFB_POS_W-1:0] scale_pos_s1;
  output reg scale_bank_s1;
  output wire [X_W-1:0] scale_x_s1;
  output reg [MFB_STAT_W-1:0] scale_baseline_s1;
  output reg [MFB_STAT_W-1:0] scale_sigma_s1;
  output wire scale_busy;

  // normalized slot
  output reg norm_slot_valid;
  output reg [MFB_LEVEL_W-1:0] norm_slot_level;
  output reg [MFB_POS_W-1:0] norm_slot_pos;
  output reg norm_slot_first;
  output reg norm_slot_last;
  output reg norm_slot_bank;
  output reg [MFB_DESC_W-1:0] norm_slot_desc;
  output reg norm_slot_short;
  output reg [MFB_NORM_W-1:0] norm_slot_data;

  // Stages: offset, half products, slice products, lower sum, upper sum, saturation
  reg scale_first_s1;
  reg scale_last_s1;
  reg [MFB_DESC_W-1:0] scale_desc_s1;
  reg scale_short_s1;
  reg scale_pad_s1;
  reg [MFB_LSAMP_W-1:0] scale_data_s1;
  reg [MFB_RECIP_W-1:0] scale_recip_s1;

  // Side band from s2 on: level, pos, first, last, bank, desc, short, zero
  reg scale_valid_s2;
  reg scale_valid_s3;
  reg scale_valid_s4;
  reg scale_valid_s5;
  reg scale_valid_s6;
  reg [SCALE_SIDE_W-1:0] scale_side_s2;
  reg [SCALE_SIDE_W-1:0] scale_side_s3;
  reg [SCALE_SIDE_W-1:0] scale_side_s4;
  reg [SCALE_SIDE_W-1:0] scale_side_s5;
  reg [SCALE_SIDE_W-1:0] scale_side_s6;

  // Operand copies, one per multiplier row: the difference once for each reciprocal slice and
  // the reciprocal once for each half of the difference
  reg signed [DIFF_W-1:0] scale_diff_for_low_s2;
  reg signed [DIFF_W-1:0] scale_diff_for_mid_s2;
  reg signed [DIFF_W-1:0] scale_diff_for_high_s2;
  reg [MFB_RECIP_W-1:0] scale_recip_for_low_s2;
  reg [MFB_RECIP_W-1:0] scale_recip_for_high_s2;

  reg signed [LOW_PROD_W-1:0] scale_low_low_s3;
  reg signed [LOW_PROD_W-1:0] scale_low_mid_s3;
  reg signed [LOW_TOP_W-1:0] scale_low_high_s3;
  reg signed [HIGH_PROD_W-1:0] scale_high_low_s3;
  reg signed [HIGH_PROD_W-1:0] scale_high_mid_s3;
  reg signed [HIGH_TOP_W-1:0] scale_high_high_s3;

  reg signed [PART_W-1:0] scale_part_low_s4;
  reg signed [PART_W-1:0] scale_part_mid_s4;
  reg signed [TOP_W-1:0] scale_part_high_s4;

  reg [UPPER_W-1:0] scale_sum_s5;
  reg [UPPER_W-1:0] scale_carry_s5;
  reg [LOWER_W-1:0] scale_lower_s5;

  reg [PROD_W-17:0] scale_prod_s6;

  wire signed [DIFF_W-1:0] scale_x_wide_s1 = {
    {(DIFF_W - X_W) {scale_data_s1[MFB_LSAMP_W-1]}}, scale_data_s1, {MFB_STAT_FRAC{1'b0}}
  };
  wire signed [DIFF_W-1:0] scale_baseline_wide_s1 = {
    scale_baseline_s1[MFB_STAT_W-1], scale_baseline_s1
  };

  assign scale_x_s1 = scale_x_wide_s1[X_W-1:0];

  // The multiply is split into three 9-bit slices of the reciprocal and two halves of the
  // difference to meet the clock, and the halves of each slice are added in the next stage
  // slices of each reciprocal copy, index 0 for the low half of the difference and 1 for the high
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_recip
      wire [MFB_RECIP_W-1:0] copy = (half == 0) ? scale_recip_for_low_s2 : scale_recip_for_high_s2;
      wire signed [RECIP_PART_W:0] low = {1'b0, copy[0+:RECIP_PART_W]};
      wire signed [RECIP_PART_W:0] mid = {1'b0, copy[RECIP_PART_W+:RECIP_PART_W]};
      wire signed [RECIP_TOP_W:0] high = {1'b0, copy[2*RECIP_PART_W+:RECIP_TOP_W]};
    end
  endgenerate

  wire signed [DIFF_SPLIT:0] scale_diff_low_low_s2 = {1'b0, scale_diff_for_low_s2[DIFF_SPLIT-1:0]};
  wire signed [DIFF_SPLIT:0] scale_diff_low_mid_s2 = {1'b0, scale_diff_for_mid_s2[DIFF_SPLIT-1:0]};
  wire signed [DIFF_SPLIT:0] scale_diff_low_high_s2 = {
    1'b0, scale_diff_for_high_s2[DIFF_SPLIT-1:0]
  };
  wire signed [DIFF_HIGH_W-1:0] scale_diff_high_low_s2 = scale_diff_for_low_s2[DIFF_W-1:DIFF_SPLIT];
  wire signed [DIFF_HIGH_W-1:0] scale_diff_high_mid_s2 = scale_diff_for_mid_s2[DIFF_W-1:DIFF_SPLIT];
  wire signed [DIFF_HIGH_W-1:0] scale_diff_high_high_s2 =
      scale_diff_for_high_s2[DIFF_W-1:DIFF_SPLIT];

  // The timer sees a ripple-carry adder, so the three slices are first reduced to a sum and a carry
  // word, and their lower bits are added in the same stage and the upper bits in the next. The 16
  // fraction bits of the product are dropped by the scaling rule.
  wire [PROD_W-1:0] scale_low_word_s4 = {
    {(PROD_W - PART_W) {scale_part_low_s4[PART_W-1]}}, scale_part_low_s4
  };
  wire [PROD_W-1:0] scale_mid_word_s4 = {
    {(PROD_W - PART_W - RECIP_PART_W) {scale_part_mid_s4[PART_W-1]}},
    scale_part_mid_s4,
    {RECIP_PART_W{1'b0}}
  };
  wire [PROD_W-1:0] scale_high_word_s4 = {scale_part_high_s4, {(2 * RECIP_PART_W) {1'b0}}};
  wire [PROD_W-1:0] scale_save_sum_s4 = scale_low_word_s4 ^ scale_mid_word_s4 ^ scale_high_word_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] scale_majority_s4 = (scale_low_word_s4 & scale_mid_word_s4) |
      (scale_low_word_s4 & scale_high_word_s4) | (scale_mid_word_s4 & scale_high_word_s4);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PROD_W-1:0] scale_save_carry_s4 = {scale_majority_s4[PROD_W-2:0], 1'b0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALE_SPLIT:0] scale_lower_sum_s4 = {1'b0, scale_save_sum_s4[SCALE_SPLIT-1:0]} +
      {1'b0, scale_save_carry_s4[SCALE_SPLIT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  wire scale_fits_s6 = (&scale_prod_s6[PROD_W-17:MFB_NORM_W-1]) ||
      !(|scale_prod_s6[PROD_W-17:MFB_NORM_W-1]);
  wire scale_high_s6 = !scale_fits_s6 && !scale_prod_s6[PROD_W-17];
  wire scale_low_s6 = !scale_fits_s6 && scale_prod_s6[PROD_W-17];
  wire scale_zero_s6 = scale_side_s6[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_s1  <= 1'b0;
      scale_valid_s2  <= 1'b0;
      scale_valid_s3  <= 1'b0;
      scale_valid_s4  <= 1'b0;
      scale_valid_s5  <= 1'b0;
      scale_valid_s6  <= 1'b0;
      norm_slot_valid <= 1'b0;
    end else begin
      scale_valid_s1  <= dec_slot_valid;
      scale_valid_s2  <= scale_valid_s1;
      scale_valid_s3  <= scale_valid_s2;
      scale_valid_s4  <= scale_valid_s3;
      scale_valid_s5  <= scale_valid_s4;
      scale_valid_s6  <= scale_valid_s5;
      norm_slot_valid <= scale_valid_s6;
    end
  end

  always @(posedge clk) begin
    scale_level_s1 <= dec_slot_level;
    scale_pos_s1 <= dec_slot_pos;
    scale_first_s1 <= dec_slot_first;
    scale_last_s1 <= dec_slot_last;
    scale_bank_s1 <= dec_slot_bank;
    scale_desc_s1 <= dec_slot_desc;
    scale_short_s1 <= dec_slot_short;
    scale_pad_s1 <= dec_slot_pad;
    scale_data_s1 <= dec_slot_data;
    scale_baseline_s1 <= scale_baseline_s0;
    scale_sigma_s1 <= scale_sigma_s0;
    scale_recip_s1 <= scale_recip_s0;

    // Offset
    scale_side_s2 <= {
      scale_level_s1,
      scale_pos_s1,
      scale_first_s1,
      scale_last_s1,
      scale_bank_s1,
      scale_desc_s1,
      scale_short_s1,
      scale_pad_s1 || scale_seed_s1
    };

    // Half products
    scale_side_s3 <= scale_side_s2;
    scale_low_low_s3 <= scale_diff_low_low_s2 * g_recip[0].low;
    scale_low_mid_s3 <= scale_diff_low_mid_s2 * g_recip[0].mid;
    scale_low_high_s3 <= scale_diff_low_high_s2 * g_recip[0].high;
    scale_high_low_s3 <= scale_diff_high_low_s2 * g_recip[1].low;
    scale_high_mid_s3 <= scale_diff_high_mid_s2 * g_recip[1].mid;
    scale_high_high_s3 <= scale_diff_high_high_s2 * g_recip[1].high;

    // Slice products
    scale_side_s4 <= scale_side_s3;
    scale_part_low_s4 <= $signed(
        {scale_high_low_s3, {DIFF_SPLIT{1'b0}}}
    ) + $signed(
        {{(PART_W - LOW_PROD_W) {scale_low_low_s3[LOW_PROD_W-1]}}, scale_low_low_s3}
    );
    scale_part_mid_s4 <= $signed(
        {scale_high_mid_s3, {DIFF_SPLIT{1'b0}}}
    ) + $signed(
        {{(PART_W - LOW_PROD_W) {scale_low_mid_s3[LOW_PROD_W-1]}}, scale_low_mid_s3}
    );
    scale_part_high_s4 <= $signed(
        {scale_high_high_s3, {DIFF_SPLIT{1'b0}}}
    ) + $signed(
        {{(TOP_W - LOW_TOP_W) {scale_low_high_s3[LOW_TOP_W-1]}}, scale_low_high_s3}
    );

    // Lower sum
    scale_side_s5 <= scale_side_s4;
    scale_sum_s5 <= scale_save_sum_s4[PROD_W-1:SCALE_SPLIT];
    scale_carry_s5 <= scale_save_carry_s4[PROD_W-1:SCALE_SPLIT];
    scale_lower_s5 <= scale_lower_sum_s4[SCALE_SPLIT:SCALE_FRAC];

    // Upper sum
    scale_side_s6 <= scale_side_s5;
    scale_prod_s6 <= {
      scale_sum_s5 + scale_carry_s5 + {{(UPPER_W - 1) {1'b0}}, scale_lower_s5[LOWER_W-1]},
      scale_lower_s5[LOWER_W-2:0]
    };

    // Saturate
    {norm_slot_level, norm_slot_pos, norm_slot_first, norm_slot_last, norm_slot_bank,
     norm_slot_desc, norm_slot_short} <= scale_side_s6[SCALE_SIDE_W-1:1];
    if (scale_zero_s6) begin
      norm_slot_data <= {MFB_NORM_W{1'b0}};
    end else if (scale_high_s6) begin
      norm_slot_data <= {1'b0, {(MFB_NORM_W - 1) {1'b1}}};
    end else if (scale_low_s6) begin
      norm_slot_data <= {1'b1, {(MFB_NORM_W - 1) {1'b0}}};
    end else begin
      norm_slot_data <= scale_prod_s6[MFB_NORM_W-1:0];
    end
  end

  // Synthesis would join equal registers and give each bit all 32 loads again, so the copies are
  // kept by attribute
  wire signed [DIFF_W-1:0] scale_diff_s1 = scale_x_wide_s1 - scale_baseline_wide_s1;

  (* keep *)
  always @(posedge clk) begin
    scale_diff_for_low_s2   <= scale_diff_s1;
    scale_diff_for_mid_s2   <= scale_diff_s1;
    scale_diff_for_high_s2  <= scale_diff_s1;
    scale_recip_for_low_s2  <= scale_recip_s1;
    scale_recip_for_high_s2 <= scale_recip_s1;
  end

  assign scale_busy = scale_valid_s1 || scale_valid_s2 || scale_valid_s3 || scale_valid_s4 ||
      scale_valid_s5 || scale_valid_s6 || norm_slot_valid;

endmodule
