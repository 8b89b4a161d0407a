// Stage-2 plan tables: each sub-band's row ratio, offset ratio and row count from the plan write
// port, and two values derived from them, the sub-band's first row in the beam's row order and its
// offset at the last active trial. A walker recomputes the derived values one sub-band a clock all
// the time, so they settle within two rounds of the last plan or ACTIVE write, long before the
// first block set can be ready.
module mfb_fdmt_sum_plan (
    clk,
    rst_n,
    regs_trials,
    plan_we,
    plan_table,
    plan_entry,
    plan_data,
    ahead_subband,
    ahead_row_ratio,
    ahead_offset_ratio,
    ahead_rows,
    ahead_base,
    ahead_last_offset,
    trial_subband,
    trial_row_ratio,
    trial_offset_ratio
);

  `include "mfb_fdmt_defs.vh"

  localparam S = FDMT_SUBBANDS;
  localparam SW = FDMT_SUBBAND_W;
  localparam QW = FDMT_Q16_W;
  localparam NW = FDMT_NROWS_W;
  localparam BASE_W = 16;
  localparam OFFSET_W = FDMT_TRIAL_W + 1;
  localparam PRODUCT_W = FDMT_ACTIVE_TRIALS_W + QW;
  localparam [3:0] TABLE_LEVEL = FDMT_LEVELS;
  localparam integer LAST_SUBBAND_ID = S - 1;
  localparam [SW-1:0] LAST_SUBBAND = LAST_SUBBAND_ID[SW-1:0];

  input wire clk;
  input wire rst_n;

  input wire [FDMT_ACTIVE_TRIALS_W-1:0] regs_trials;

  input wire plan_we;
  input wire [FDMT_TABLE_W-1:0] plan_table;
  input wire [FDMT_ENTRY_W-1:0] plan_entry;
  // The ratio fields of the merge levels belong to the tree
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [31:0] plan_data;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [SW-1:0] ahead_subband;
  output wire [QW-1:0] ahead_row_ratio;
  output wire [QW-1:0] ahead_offset_ratio;
  output wire [NW-1:0] ahead_rows;
  output wire [BASE_W-1:0] ahead_base;
  output wire [OFFSET_W-1:0] ahead_last_offset;

  input wire [SW-1:0] trial_subband;
  output wire [QW-1:0] trial_row_ratio;
  output wire [QW-1:0] trial_offset_ratio;

  reg [QW-1:0] row_ratio[0:S-1];
  reg [QW-1:0] offset_ratio[0:S-1];
  reg [NW-1:0] rows[0:S-1];
  reg [BASE_W-1:0] base[0:S-1];
  reg [OFFSET_W-1:0] last_offset[0:S-1];

  // Plan writes
  wire entry_inside = plan_entry < S;
  wire [SW-1:0] entry = plan_entry[SW-1:0];

  always @(posedge clk) begin
    if (plan_we && entry_inside) begin
      if (plan_table == TABLE_LEVEL) begin
        rows[entry] <= plan_data[FDMT_PE_ROWS_LSB+:NW];
      end
      if (plan_table == FDMT_TABLE_ROW) begin
        row_ratio[entry] <= plan_data[QW-1:0];
      end
      if (plan_table == FDMT_TABLE_OFFSET) begin
        offset_ratio[entry] <= plan_data[QW-1:0];
      end
    end
  end

  // Derived values, one sub-band a clock
  localparam [PRODUCT_W-1:0] HALF = FDMT_Q16_HALF;

  reg [SW-1:0] walk;
  reg [SW-1:0] walk_s1;
  reg [QW-1:0] walk_ratio_s1;
  reg [SW-1:0] walk_s2;
  // An offset never exceeds its trial, so the product's top bits and fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] walk_product_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FDMT_ACTIVE_TRIALS_W-1:0] last_trial = regs_trials - 1'b1;
  wire [SW-1:0] walk_prev = walk - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk <= {SW{1'b0}};
      walk_s1 <= {SW{1'b0}};
      walk_s2 <= {SW{1'b0}};
    end else begin
      walk <= (walk == LAST_SUBBAND) ? {SW{1'b0}} : walk + 1'b1;
      walk_s1 <= walk;
      walk_s2 <= walk_s1;
    end
  end

  always @(posedge clk) begin
    base[walk] <= (walk == {SW{1'b0}}) ? {BASE_W{1'b0}} :
        base[walk_prev] + {{(BASE_W - NW) {1'b0}}, rows[walk_prev]};
    walk_ratio_s1 <= offset_ratio[walk];
    walk_product_s2 <= last_trial * walk_ratio_s1 + HALF;
    last_offset[walk_s2] <= walk_product_s2[16+:OFFSET_W];
  end

  assign ahead_row_ratio = row_ratio[ahead_subband];
  assign ahead_offset_ratio = offset_ratio[ahead_subband];
  assign ahead_rows = rows[ahead_subband];
  assign ahead_base = base[ahead_subband];
  assign ahead_last_offset = last_offset[ahead_subband];
  assign trial_row_ratio = row_ratio[trial_subband];
  assign trial_offset_ratio = offset_ratio[trial_subband];

endmodule
