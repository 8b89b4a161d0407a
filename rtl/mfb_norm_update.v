// Smoothed statistics update of the normalizer
//
// A new median and sigma move the loaded baseline and sigma by their difference shifted right by
// the series' smoothing shift, an exponential step without a multiply. A seed block takes the
// new estimates as they are. The operands are registered first, because the loaded values come
// through a mux on the level and bank, and the result leaves four clocks after the estimates,
// before the floor.
module mfb_norm_update (
    clk,
    rst_n,
    stats_out_valid,
    stats_out_bank,
    stats_out_level,
    stats_out_median,
    stats_out_sigma,
    update_seed_u0,
    update_shift_u0,
    update_baseline_u0,
    update_sigma_u0,
    update_valid_u4,
    update_bank_u4,
    update_level_u4,
    update_new_baseline_u4,
    update_new_sigma_u4,
    update_busy
);

  `include "mfb_defs.vh"

  localparam X_W = MFB_LSAMP_W + MFB_STAT_FRAC;
  localparam DIFF_W = MFB_STAT_W + 1;

  input wire clk;
  input wire rst_n;

  // new estimates and the series state of their bank
  input wire stats_out_valid;
  input wire stats_out_bank;
  input wire [MFB_LEVEL_W-1:0] stats_out_level;
  input wire [X_W-1:0] stats_out_median;
  input wire [X_W:0] stats_out_sigma;
  input wire update_seed_u0;
  input wire [MFB_SHIFT_W-1:0] update_shift_u0;
  input wire [MFB_STAT_W-1:0] update_baseline_u0;
  input wire [MFB_STAT_W-1:0] update_sigma_u0;

  // smoothed values
  output reg update_valid_u4;
  output reg update_bank_u4;
  output reg [MFB_LEVEL_W-1:0] update_level_u4;
  output reg [MFB_STAT_W-1:0] update_new_baseline_u4;
  output reg [MFB_STAT_W-1:0] update_new_sigma_u4;
  output wire update_busy;

  reg update_valid_u1;
  reg update_bank_u1;
  reg [MFB_LEVEL_W-1:0] update_level_u1;
  reg update_seed_u1;
  reg [MFB_SHIFT_W-1:0] update_shift_u1;
  reg signed [MFB_STAT_W-1:0] update_median_u1;
  reg [MFB_STAT_W-1:0] update_sigma_u1;
  reg signed [MFB_STAT_W-1:0] update_baseline_u1;
  reg [MFB_STAT_W-1:0] update_old_sigma_u1;

  reg update_valid_u2;
  reg update_bank_u2;
  reg [MFB_LEVEL_W-1:0] update_level_u2;
  reg update_seed_u2;
  reg [MFB_SHIFT_W-1:0] update_shift_u2;
  reg signed [MFB_STAT_W-1:0] update_median_u2;
  reg [MFB_STAT_W-1:0] update_sigma_u2;
  reg signed [MFB_STAT_W-1:0] update_baseline_u2;
  reg [MFB_STAT_W-1:0] update_old_sigma_u2;
  reg signed [DIFF_W-1:0] update_base_step_u2;
  reg signed [DIFF_W-1:0] update_sigma_step_u2;

  reg update_valid_u3;
  reg update_bank_u3;
  reg [MFB_LEVEL_W-1:0] update_level_u3;
  reg update_seed_u3;
  reg signed [MFB_STAT_W-1:0] update_median_u3;
  reg [MFB_STAT_W-1:0] update_sigma_u3;
  reg signed [MFB_STAT_W-1:0] update_baseline_u3;
  reg [MFB_STAT_W-1:0] update_old_sigma_u3;
  reg signed [DIFF_W-1:0] update_base_step_u3;
  reg signed [DIFF_W-1:0] update_sigma_step_u3;

  wire signed [DIFF_W-1:0] update_baseline_wide_u3 = {
    update_baseline_u3[MFB_STAT_W-1], update_baseline_u3
  };
  wire signed [DIFF_W-1:0] update_old_sigma_wide_u3 = {1'b0, update_old_sigma_u3};
  // Both sums lie between the old value and the new estimate, so their top bit is redundant
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] update_base_sum_u3 = update_baseline_wide_u3 + update_base_step_u3;
  wire signed [DIFF_W-1:0] update_sigma_sum_u3 = update_old_sigma_wide_u3 + update_sigma_step_u3;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_u1 <= 1'b0;
      update_valid_u2 <= 1'b0;
      update_valid_u3 <= 1'b0;
      update_valid_u4 <= 1'b0;
    end else begin
      update_valid_u1 <= stats_out_valid;
      update_valid_u2 <= update_valid_u1;
      update_valid_u3 <= update_valid_u2;
      update_valid_u4 <= update_valid_u3;
    end
  end

  always @(posedge clk) begin
    // Operands
    update_bank_u1 <= stats_out_bank;
    update_level_u1 <= stats_out_level;
    update_seed_u1 <= update_seed_u0;
    update_shift_u1 <= update_shift_u0;
    update_median_u1 <= {{(MFB_STAT_W - X_W) {stats_out_median[X_W-1]}}, stats_out_median};
    update_sigma_u1 <= {{(MFB_STAT_W - X_W - 1) {1'b0}}, stats_out_sigma};
    update_baseline_u1 <= update_baseline_u0;
    update_old_sigma_u1 <= update_sigma_u0;

    // Differences
    update_bank_u2 <= update_bank_u1;
    update_level_u2 <= update_level_u1;
    update_seed_u2 <= update_seed_u1;
    update_shift_u2 <= update_shift_u1;
    update_median_u2 <= update_median_u1;
    update_sigma_u2 <= update_sigma_u1;
    update_baseline_u2 <= update_baseline_u1;
    update_old_sigma_u2 <= update_old_sigma_u1;
    update_base_step_u2 <= $signed(
        {update_median_u1[MFB_STAT_W-1], update_median_u1}
    ) - $signed(
        {update_baseline_u1[MFB_STAT_W-1], update_baseline_u1}
    );
    update_sigma_step_u2 <= $signed({1'b0, update_sigma_u1}) - $signed({1'b0, update_old_sigma_u1});

    // Arithmetic shifts
    update_bank_u3 <= update_bank_u2;
    update_level_u3 <= update_level_u2;
    update_seed_u3 <= update_seed_u2;
    update_median_u3 <= update_median_u2;
    update_sigma_u3 <= update_sigma_u2;
    update_baseline_u3 <= update_baseline_u2;
    update_old_sigma_u3 <= update_old_sigma_u2;
    update_base_step_u3 <= update_base_step_u2 >>> update_shift_u2;
    update_sigma_step_u3 <= update_sigma_step_u2 >>> update_shift_u2;

    // Sums, or the raw estimates of a seed block
    update_bank_u4 <= update_bank_u3;
    update_level_u4 <= update_level_u3;
    if (update_seed_u3) begin
      update_new_baseline_u4 <= update_median_u3;
      update_new_sigma_u4 <= update_sigma_u3;
    end else begin
      update_new_baseline_u4 <= update_base_sum_u3[MFB_STAT_W-1:0];
      update_new_sigma_u4 <= update_sigma_sum_u3[MFB_STAT_W-1:0];
    end
  end

  assign update_busy = update_valid_u1 || update_valid_u2 || update_valid_u3 || update_valid_u4;

endmodule
