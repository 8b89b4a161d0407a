// First stage of the front end: initialization rows and the merge levels done on chip.
//
// The stages form a chain, each passing rows of one spectrum at a time with the spectrum's
// descriptor, sub-band by sub-band and row by row. Every merge level holds two spectra, one being
// written and one being read, so the levels work on consecutive spectra side by side. Plan errors
// of all levels are added up for the counter.
module mfb_fdmt_tree (
    clk,
    rst_n,
    regs_plan_we,
    regs_plan_table,
    regs_plan_entry,
    regs_plan_data,
    in_ch_valid,
    in_ch_ready,
    in_ch_value,
    in_ch_first,
    in_ch_last,
    in_spec_beam,
    in_spec_index,
    in_spec_restart,
    tree_row_valid,
    tree_row_ready,
    tree_row_value,
    tree_row_first,
    tree_row_last,
    tree_spec_beam,
    tree_spec_index,
    tree_spec_restart,
    tree_cnt_plan_err,
    tree_idle
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam VW = FDMT_VALUE_W;
  localparam RW = FDMT_ROW_W;
  localparam K = FDMT_LEVELS;
  localparam ERR_W = 4;

  input wire clk;
  input wire rst_n;

  // Plan write port
  input wire regs_plan_we;
  input wire [FDMT_TABLE_W-1:0] regs_plan_table;
  input wire [FDMT_ENTRY_W-1:0] regs_plan_entry;
  input wire [FDMT_PE_W-1:0] regs_plan_data;

  // Channels from the input unit
  input wire in_ch_valid;
  output wire in_ch_ready;
  input wire [VW-1:0] in_ch_value;
  input wire in_ch_first;
  input wire in_ch_last;
  input wire [BW-1:0] in_spec_beam;
  input wire [IW-1:0] in_spec_index;
  input wire in_spec_restart;

  // Rows of the last level to the corner turn
  output wire tree_row_valid;
  input wire tree_row_ready;
  output wire [RW-1:0] tree_row_value;
  output wire tree_row_first;
  output wire tree_row_last;
  output wire [BW-1:0] tree_spec_beam;
  output wire [IW-1:0] tree_spec_index;
  output wire tree_spec_restart;
  output reg [ERR_W-1:0] tree_cnt_plan_err;
  output reg tree_idle;

  // Row streams between stages, stage 0 being the initialization rows
  wire [K:0] stage_valid;
  wire [K:0] stage_ready;
  wire [(K+1)*RW-1:0] stage_value;
  wire [K:0] stage_first;
  wire [K:0] stage_last;
  wire [K:0] stage_odd;
  wire [(K+1)*BW-1:0] stage_beam;
  wire [(K+1)*IW-1:0] stage_index;
  wire [K:0] stage_restart;
  wire [K:0] stage_idle_next;
  wire [K:1] slice_empty_next;
  wire [K-1:0] merge_plan_err;

  mfb_fdmt_tree_init u_init (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_plan_we     (regs_plan_we),
      .regs_plan_table  (regs_plan_table),
      .regs_plan_entry  (regs_plan_entry),
      .regs_plan_data   (regs_plan_data),
      .in_ch_valid      (in_ch_valid),
      .in_ch_ready      (in_ch_ready),
      .in_ch_value      (in_ch_value),
      .in_ch_first      (in_ch_first),
      .in_ch_last       (in_ch_last),
      .in_spec_beam     (in_spec_beam),
      .in_spec_index    (in_spec_index),
      .in_spec_restart  (in_spec_restart),
      .init_row_valid   (stage_valid[0]),
      .init_row_ready   (stage_ready[0]),
      .init_row_value   (stage_value[0+:RW]),
      .init_row_first   (stage_first[0]),
      .init_row_last    (stage_last[0]),
      .init_row_odd     (stage_odd[0]),
      .init_spec_beam   (stage_beam[0+:BW]),
      .init_spec_index  (stage_index[0+:IW]),
      .init_spec_restart(stage_restart[0]),
      .init_idle_next   (stage_idle_next[0])
  );

  genvar level;
  generate
    for (level = 1; level <= K; level = level + 1) begin : g_level
      // Rows enter each merge level through a register slice, because in the large build the
      // level's queue read and the next level's buffer read together missed the clock
      localparam SLICE_W = RW + 3 + BW + IW + 1;
      wire src_valid;
      wire src_ready;
      wire [RW-1:0] src_value;
      wire src_first;
      wire src_last;
      wire src_odd;
      wire [BW-1:0] src_beam;
      wire [IW-1:0] src_index;
      wire src_restart;

      mfb_fdmt_tree_skid #(
          .WIDTH(SLICE_W)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .up_valid(stage_valid[level-1]),
          .up_ready(stage_ready[level-1]),
          .up_data({
            stage_value[(level-1)*RW+:RW],
            stage_first[level-1],
            stage_last[level-1],
            stage_odd[level-1],
            stage_beam[(level-1)*BW+:BW],
            stage_index[(level-1)*IW+:IW],
            stage_restart[level-1]
          }),
          .down_valid(src_valid),
          .down_ready(src_ready),
          .down_data({src_value, src_first, src_last, src_odd, src_beam, src_index, src_restart}),
          .skid_empty_next(slice_empty_next[level])
      );

      mfb_fdmt_tree_merge #(
          .LEVEL(level)
      ) u_merge (
          .clk               (clk),
          .rst_n             (rst_n),
          .regs_plan_we      (regs_plan_we),
          .regs_plan_table   (regs_plan_table),
          .regs_plan_entry   (regs_plan_entry),
          .regs_plan_data    (regs_plan_data),
          .src_row_valid     (src_valid),
          .src_row_ready     (src_ready),
          .src_row_value     (src_value),
          .src_row_first     (src_first),
          .src_row_last      (src_last),
          .src_row_odd       (src_odd),
          .src_spec_beam     (src_beam),
          .src_spec_index    (src_index),
          .src_spec_restart  (src_restart),
          .merge_row_valid   (stage_valid[level]),
          .merge_row_ready   (stage_ready[level]),
          .merge_row_value   (stage_value[level*RW+:RW]),
          .merge_row_first   (stage_first[level]),
          .merge_row_last    (stage_last[level]),
          .merge_row_odd     (stage_odd[level]),
          .merge_spec_beam   (stage_beam[level*BW+:BW]),
          .merge_spec_index  (stage_index[level*IW+:IW]),
          .merge_spec_restart(stage_restart[level]),
          .merge_plan_err    (merge_plan_err[level-1]),
          .merge_idle_next   (stage_idle_next[level])
      );
    end
  endgenerate

  assign tree_row_valid = stage_valid[K];
  assign stage_ready[K] = tree_row_ready;
  assign tree_row_value = stage_value[K*RW+:RW];
  assign tree_row_first = stage_first[K];
  assign tree_row_last = stage_last[K];
  assign tree_spec_beam = stage_beam[K*BW+:BW];
  assign tree_spec_index = stage_index[K*IW+:IW];
  assign tree_spec_restart = stage_restart[K];

  // Plan errors of every stage in one clock
  reg [ERR_W-1:0] err_sum;

  integer stage;
  always @(*) begin
    err_sum = {ERR_W{1'b0}};
    for (stage = 0; stage < K; stage = stage + 1) begin
      err_sum = err_sum + {{(ERR_W - 1) {1'b0}}, merge_plan_err[stage]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_cnt_plan_err <= {ERR_W{1'b0}};
    end else begin
      tree_cnt_plan_err <= err_sum;
    end
  end

  // Idle from the stages' next state, so that it leaves the unit from a flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_idle <= 1'b1;
    end else begin
      tree_idle <= &stage_idle_next && &slice_empty_next;
    end
  end

  // Sub-band parity of the last level has no reader
  wire unused_odd = stage_odd[K];

endmodule
