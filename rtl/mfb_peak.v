// Peak detector
//
// Each level of the series keeps a look-back of every template output of its last two samples, in
// the series' context bank. A slot confirms the previous sample of its level as a peak when that
// sample rose above its predecessor, was above threshold, and is not below the new one. The time
// fraction and the tau refinement are parabola vertices, divided out in pipelined restoring dividers,
// and the candidate leaves together with the slot that confirmed it.
module mfb_peak (
    clk,
    rst_n,
    regs_thr_bank0,
    regs_thr_bank1,
    sel_slot_valid,
    sel_slot_level,
    sel_slot_pos,
    sel_slot_first,
    sel_slot_last,
    sel_slot_bank,
    sel_slot_desc,
    sel_slot_short,
    sel_slot_y,
    sel_slot_gd,
    sel_slot_best,
    sel_slot_best_k,
    sel_slot_sat,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_wb_valid,
    ctx_wb_bank,
    ctx_wb_beat,
    peak_wb_data,
    peak_retire_valid,
    peak_retire_bank,
    peak_slot_valid,
    peak_slot_level,
    peak_slot_pos,
    peak_slot_first,
    peak_slot_last,
    peak_slot_bank,
    peak_slot_desc,
    peak_slot_short,
    peak_cand_valid,
    peak_cand_level,
    peak_cand_offset,
    peak_cand_frac,
    peak_cand_tmpl,
    peak_cand_snr,
    peak_cand_gd,
    peak_cand_taus,
    peak_cand_tau8,
    peak_cand_sat,
    peak_cnt_cand
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // threshold banks, of which only the detection threshold is used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_THR_W-1:0] regs_thr_bank0;
  input wire [MFB_THR_W-1:0] regs_thr_bank1;
  /* verilator lint_on UNUSEDSIGNAL */

  // slots in
  input wire sel_slot_valid;
  input wire [MFB_LEVEL_W-1:0] sel_slot_level;
  input wire [MFB_POS_W-1:0] sel_slot_pos;
  input wire sel_slot_first;
  input wire sel_slot_last;
  input wire sel_slot_bank;
  input wire [MFB_DESC_W-1:0] sel_slot_desc;
  input wire sel_slot_short;
  input wire [MFB_Y_W-1:0] sel_slot_y;
  input wire [MFB_GDV_W-1:0] sel_slot_gd;
  input wire [MFB_SNR_W-1:0] sel_slot_best;
  input wire [MFB_TMPL_W-1:0] sel_slot_best_k;
  input wire sel_slot_sat;

  // context load and writeback
  input wire ctx_ld_valid;
  input wire ctx_ld_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  input wire [MFB_CTX_DATA_W-1:0] ctx_ld_data;
  input wire ctx_wb_valid;
  input wire ctx_wb_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  output wire [MFB_CTX_DATA_W-1:0] peak_wb_data;
  output wire peak_retire_valid;
  output wire peak_retire_bank;

  // slots out
  output wire peak_slot_valid;
  output wire [MFB_LEVEL_W-1:0] peak_slot_level;
  output wire [MFB_POS_W-1:0] peak_slot_pos;
  output wire peak_slot_first;
  output wire peak_slot_last;
  output wire peak_slot_bank;
  output wire [MFB_DESC_W-1:0] peak_slot_desc;
  output wire peak_slot_short;

  // candidates
  output reg peak_cand_valid;
  output reg [MFB_LEVEL_W-1:0] peak_cand_level;
  output reg [MFB_OFFSET_W-1:0] peak_cand_offset;
  output reg [MFB_FRAC_W-1:0] peak_cand_frac;
  output reg [MFB_TMPL_W-1:0] peak_cand_tmpl;
  output reg [MFB_SNR_W-1:0] peak_cand_snr;
  output reg [MFB_GD_W-1:0] peak_cand_gd;
  output reg [MFB_TAUS_W-1:0] peak_cand_taus;
  output reg [MFB_TAU8_W-1:0] peak_cand_tau8;
  output reg peak_cand_sat;
  output wire peak_cnt_cand;

  // Sizes
  localparam ENTRIES = 2 * MFB_LEVELS;
  localparam STATE_W = MFB_CTX_PEAK_STATE_W - MFB_PEAK_SHADOW_W - MFB_PEAK_RAIL_W;
  localparam SHADOW_W = MFB_PEAK_SHADOW_W;
  localparam RAIL_W = MFB_PEAK_RAIL_W;
  localparam COUNT_W = SHADOW_W - MFB_SNR_W;
  localparam [COUNT_W-1:0] SHADOW_NONE = {COUNT_W{1'b1}};
  localparam integer SHADOW_WINDOW_INT = MFB_TAPS / 2;
  localparam [COUNT_W-1:0] SHADOW_WINDOW = SHADOW_WINDOW_INT[COUNT_W-1:0];
  localparam DIV_W = MFB_SNR_W + 4;
  localparam FRAC_STEPS = MFB_FRAC_W;
  localparam TAU_STEPS = MFB_FRAC_W - 1;
  localparam TAU_REFINE_W = TAU_STEPS;
  localparam TAU_LOG2_W = 3;
  localparam TAU8_FRAC = 3;
  localparam [MFB_LEVEL_W:0] BANK1_ENTRY = MFB_LEVELS;

  // Look-back fields of one level. The rise bit says that the latest sample rose within its run
  // and beat the threshold of its own block set, and it keeps its own group delay, so a peak
  // confirmed by the next block never looks at a bank swapped in since.
  localparam ST_PREV_LSB = 0;
  localparam ST_LAST_LSB = MFB_Y_W;
  localparam ST_RUN_BIT = 2 * MFB_Y_W;
  localparam ST_RISE_BIT = 2 * MFB_Y_W + 1;
  localparam ST_TMPL_LSB = 2 * MFB_Y_W + 2;
  localparam ST_GD_LSB = ST_TMPL_LSB + MFB_TMPL_W;

  // Candidate pipeline: look-back read, differences, denominators, dividers, rounding, then a
  // wait for the tau template, which takes the vertex values and a second divide
  localparam DIV_FIRST = 4;
  localparam ROUND_STAGE = DIV_FIRST + FRAC_STEPS;
  localparam TAU_STAGE = FRAC_STEPS + 2 * TAU_STEPS + 7;
  localparam LATENCY = TAU_STAGE + 1;
  localparam LATE_STAGES = TAU_STAGE - ROUND_STAGE;

  // Side band: valid, first, last, bank, short, level, pos
  localparam SIDE_W = 5 + MFB_LEVEL_W + MFB_POS_W;
  localparam SIDE_VALID = SIDE_W - 1;
  localparam SIDE_FIRST = SIDE_W - 2;
  localparam SIDE_LAST = SIDE_W - 3;
  localparam SIDE_BANK = SIDE_W - 4;
  localparam SIDE_SHORT = SIDE_W - 5;

  // Series state captured at the first slot
  reg peak_cbank_q;
  reg peak_seed_q;
  reg [MFB_DESC_W-1:0] peak_desc_q;

  wire [1:0] slot_verdict = sel_slot_desc[MFB_DESC_VERDICT_LSB+:2];
  wire slot_restart = sel_slot_valid && sel_slot_first && (slot_verdict != MFB_VERDICT_CONT);
  wire slot_seed = sel_slot_first ? (slot_verdict == MFB_VERDICT_SEED) : peak_seed_q;
  wire slot_cbank = sel_slot_first ? sel_slot_desc[MFB_DESC_CBANK_BIT] : peak_cbank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_cbank_q <= 1'b0;
      peak_seed_q  <= 1'b0;
      peak_desc_q  <= {MFB_DESC_W{1'b0}};
    end else if (sel_slot_valid && sel_slot_first) begin
      peak_cbank_q <= sel_slot_desc[MFB_DESC_CBANK_BIT];
      peak_seed_q  <= slot_verdict == MFB_VERDICT_SEED;
      peak_desc_q  <= sel_slot_desc;
    end
  end

  // Look-back of the slot's level. A gap or seed block clears every level of its bank on its
  // first slot, and that slot reads the cleared state in the same clock.
  wire [ENTRIES*STATE_W-1:0] state_all;
  wire [MFB_LEVEL_W:0] slot_entry = sel_slot_bank ? BANK1_ENTRY + {1'b0, sel_slot_level} :
      {1'b0, sel_slot_level};
  reg [STATE_W-1:0] look;
  integer entry_index;

  always @* begin
    look = {STATE_W{1'b0}};
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      if (!slot_restart && (slot_entry == entry_index[MFB_LEVEL_W:0])) begin
        look = state_all[entry_index*STATE_W+:STATE_W];
      end
    end
  end

  wire [MFB_Y_W-1:0] look_prev = look[ST_PREV_LSB+:MFB_Y_W];
  wire [MFB_Y_W-1:0] look_last = look[ST_LAST_LSB+:MFB_Y_W];
  wire look_run = look[ST_RUN_BIT];
  wire look_rise = look[ST_RISE_BIT];
  wire [MFB_TMPL_W-1:0] look_tmpl = look[ST_TMPL_LSB+:MFB_TMPL_W];
  wire [MFB_GD_W-1:0] look_gd = look[ST_GD_LSB+:MFB_GD_W];

  // Peak test of the latest sample against the new one
  wire signed [MFB_SNR_W-1:0] det = slot_cbank ?
      regs_thr_bank1[MFB_THR_DET_LSB+:MFB_SNR_W] : regs_thr_bank0[MFB_THR_DET_LSB+:MFB_SNR_W];
  wire signed [MFB_SNR_W-1:0] new_best = sel_slot_best;

  // Outputs of the latest sample's winner, and the tau neighbours
  reg signed [MFB_SNR_W-1:0] last_best;
  reg signed [MFB_SNR_W-1:0] prev_of_winner;
  reg signed [MFB_SNR_W-1:0] new_of_winner;
  reg [MFB_GD_W-1:0] new_gd;
  integer tmpl_index;

  always @* begin
    last_best = {MFB_SNR_W{1'b0}};
    prev_of_winner = {MFB_SNR_W{1'b0}};
    new_of_winner = {MFB_SNR_W{1'b0}};
    new_gd = {MFB_GD_W{1'b0}};
    for (tmpl_index = 0; tmpl_index < MFB_TEMPLATES; tmpl_index = tmpl_index + 1) begin
      if (look_tmpl == tmpl_index[MFB_TMPL_W-1:0]) begin
        last_best = look_last[tmpl_index*MFB_SNR_W+:MFB_SNR_W];
        prev_of_winner = look_prev[tmpl_index*MFB_SNR_W+:MFB_SNR_W];
        new_of_winner = sel_slot_y[tmpl_index*MFB_SNR_W+:MFB_SNR_W];
      end
      if (sel_slot_best_k == tmpl_index[MFB_TMPL_W-1:0]) begin
        new_gd = sel_slot_gd[tmpl_index*MFB_GD_W+:MFB_GD_W];
      end
    end
  end

  wire slot_peak = sel_slot_valid && look_run && look_rise && (last_best >= new_best);
  wire new_rise = !slot_seed && look_run && (last_best < new_best) && (new_best > det);

  // The look-back retires with the shadow records, which are written at the end of the pipeline
  wire [MFB_CTX_DATA_W-1:0] look_wb_data;
  wire [MFB_CTX_DATA_W-1:0] shadow_wb_data;
  wire [MFB_CTX_DATA_W-1:0] rail_wb_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire look_retire_valid;
  wire look_retire_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  assign peak_wb_data = look_wb_data | shadow_wb_data | rail_wb_data;

  wire [STATE_W-1:0] look_next;
  assign look_next[ST_PREV_LSB+:MFB_Y_W] = look_last;
  assign look_next[ST_LAST_LSB+:MFB_Y_W] = sel_slot_y;
  assign look_next[ST_RUN_BIT] = !slot_seed;
  assign look_next[ST_RISE_BIT] = new_rise;
  assign look_next[ST_TMPL_LSB+:MFB_TMPL_W] = sel_slot_best_k;
  assign look_next[ST_GD_LSB+:MFB_GD_W] = new_gd;

  mfb_level_bank #(
      .STATE_W    (STATE_W),
      .LEVEL_BEATS(MFB_CTX_PEAK_LEVEL_BEATS),
      .FIRST_BEAT (MFB_CTX_PEAK_BEAT)
  ) u_look (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_slot_valid  (sel_slot_valid),
      .bank_slot_bank   (sel_slot_bank),
      .bank_slot_level  (sel_slot_level),
      .bank_slot_last   (sel_slot_last),
      .bank_slot_clear  (slot_restart),
      .bank_slot_next   (look_next),
      .ctx_ld_valid     (ctx_ld_valid),
      .ctx_ld_bank      (ctx_ld_bank),
      .ctx_ld_beat      (ctx_ld_beat),
      .ctx_ld_data      (ctx_ld_data),
      .ctx_wb_valid     (ctx_wb_valid),
      .ctx_wb_bank      (ctx_wb_bank),
      .ctx_wb_beat      (ctx_wb_beat),
      .bank_state_all   (state_all),
      .bank_wb_data     (look_wb_data),
      .bank_retire_valid(look_retire_valid),
      .bank_retire_bank (look_retire_bank)
  );

  // Rail flags of the previous and the latest sample of each level, after the shadow record. A peak
  // is saturated when the window of the sample before it, its own or the one after it held a rail.
  wire [ENTRIES*RAIL_W-1:0] rail_all;
  reg [RAIL_W-1:0] look_rail;

  always @* begin
    look_rail = {RAIL_W{1'b0}};
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      if (!slot_restart && (slot_entry == entry_index[MFB_LEVEL_W:0])) begin
        look_rail = rail_all[entry_index*RAIL_W+:RAIL_W];
      end
    end
  end

  wire slot_sat = look_rail[0] || look_rail[1] || sel_slot_sat;

  /* verilator lint_off UNUSEDSIGNAL */
  wire rail_retire_valid;
  wire rail_retire_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  mfb_level_bank #(
      .STATE_W    (RAIL_W),
      .LEVEL_BEATS(MFB_CTX_PEAK_LEVEL_BEATS),
      .FIRST_BEAT (MFB_CTX_PEAK_BEAT),
      .FIRST_BIT  (STATE_W + SHADOW_W)
  ) u_rail (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_slot_valid  (sel_slot_valid),
      .bank_slot_bank   (sel_slot_bank),
      .bank_slot_level  (sel_slot_level),
      .bank_slot_last   (sel_slot_last),
      .bank_slot_clear  (slot_restart),
      .bank_slot_next   ({sel_slot_sat, look_rail[1]}),
      .ctx_ld_valid     (ctx_ld_valid),
      .ctx_ld_bank      (ctx_ld_bank),
      .ctx_ld_beat      (ctx_ld_beat),
      .ctx_ld_data      (ctx_ld_data),
      .ctx_wb_valid     (ctx_wb_valid),
      .ctx_wb_bank      (ctx_wb_bank),
      .ctx_wb_beat      (ctx_wb_beat),
      .bank_state_all   (rail_all),
      .bank_wb_data     (rail_wb_data),
      .bank_retire_valid(rail_retire_valid),
      .bank_retire_bank (rail_retire_bank)
  );

  // Side band pipeline
  reg [LATENCY*SIDE_W-1:0] peak_side_pipe;
  wire [SIDE_W-1:0] slot_side = {
    sel_slot_valid,
    sel_slot_first,
    sel_slot_last,
    sel_slot_bank,
    sel_slot_short,
    sel_slot_level,
    sel_slot_pos
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_side_pipe <= {(LATENCY * SIDE_W) {1'b0}};
    end else begin
      peak_side_pipe <= {peak_side_pipe[(LATENCY-1)*SIDE_W-1:0], slot_side};
    end
  end

  // Parabola points
  reg peak_s1;
  reg [MFB_LEVEL_W-1:0] level_s1;
  reg [MFB_POS_W-1:0] pos_s1;
  reg [MFB_TMPL_W-1:0] tmpl_s1;
  reg [MFB_GD_W-1:0] gd_s1;
  reg signed [MFB_SNR_W-1:0] before_s1;
  reg signed [MFB_SNR_W-1:0] centre_s1;
  reg signed [MFB_SNR_W-1:0] after_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_s1 <= 1'b0;
    end else begin
      peak_s1 <= slot_peak;
    end
  end

  always @(posedge clk) begin
    level_s1 <= sel_slot_level;
    pos_s1 <= sel_slot_pos;
    tmpl_s1 <= look_tmpl;
    gd_s1 <= look_gd;
    before_s1 <= prev_of_winner;
    centre_s1 <= last_best;
    after_s1 <= new_of_winner;
  end

  // Differences and sums
  reg signed [MFB_SNR_W:0] num_s2;
  reg signed [MFB_SNR_W:0] num_neg_s2;
  reg signed [MFB_SNR_W:0] ends_s2;
  reg signed [MFB_SNR_W-1:0] centre_s2;
  reg [MFB_OFFSET_W-1:0] offset_s2;

  always @(posedge clk) begin
    num_s2 <= after_s1 - before_s1;
    num_neg_s2 <= before_s1 - after_s1;
    ends_s2 <= after_s1 + before_s1;
    centre_s2 <= centre_s1;
    offset_s2 <= {1'b0, pos_s1} - 1'b1;
  end

  // Magnitudes and denominators
  reg [DIV_W-1:0] mag_s3;
  reg [DIV_W-1:0] den_s3;
  reg neg_s3;

  wire signed [DIV_W-1:0] den_wide = ({{(DIV_W - MFB_SNR_W) {centre_s2[MFB_SNR_W-1]}}, centre_s2} <<< 2) -
      ({{(DIV_W - MFB_SNR_W - 1) {ends_s2[MFB_SNR_W]}}, ends_s2} <<< 1);

  always @(posedge clk) begin
    neg_s3 <= num_s2[MFB_SNR_W];
    mag_s3 <= num_s2[MFB_SNR_W] ? {{(DIV_W - MFB_SNR_W - 1) {1'b0}}, num_neg_s2} :
        {{(DIV_W - MFB_SNR_W - 1) {1'b0}}, num_s2};
    den_s3 <= den_wide;
  end

  // Dividers
  wire [FRAC_STEPS-1:0] frac_quot;

  mfb_peak_div #(
      .WIDTH(DIV_W),
      .STEPS(FRAC_STEPS)
  ) u_frac_div (
      .clk     (clk),
      .div_num (mag_s3),
      .div_den (den_s3),
      .div_quot(frac_quot)
  );

  // Tau template from every template's outputs around the peak
  wire [MFB_TAUS_W-1:0] tau_state_s20;
  wire signed [TAU_REFINE_W-1:0] tau_refine_s20;

  mfb_peak_tau u_tau (
      .clk           (clk),
      .tau_before    (look_prev),
      .tau_centre    (look_last),
      .tau_after     (sel_slot_y),
      .tau_state_s20 (tau_state_s20),
      .tau_refine_s20(tau_refine_s20)
  );

  // Values that wait for the dividers
  localparam WAIT_W = 2 + MFB_OFFSET_W + MFB_SNR_W + MFB_GD_W + MFB_TMPL_W + MFB_LEVEL_W;
  localparam WAIT_STAGES = FRAC_STEPS;

  reg [WAIT_STAGES*WAIT_W-1:0] peak_wait_pipe;
  reg [WAIT_STAGES-1:0] peak_valid_pipe;
  reg [MFB_LEVEL_W-1:0] level_s3;
  reg [MFB_TMPL_W-1:0] tmpl_s3;
  reg [MFB_GD_W-1:0] gd_s3;
  reg [MFB_SNR_W-1:0] centre_s3;
  reg [MFB_OFFSET_W-1:0] offset_s3;
  reg peak_s2;
  reg peak_s3;
  reg [MFB_LEVEL_W-1:0] level_s2;
  reg [MFB_TMPL_W-1:0] tmpl_s2;
  reg [MFB_GD_W-1:0] gd_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_s2 <= 1'b0;
      peak_s3 <= 1'b0;
      peak_valid_pipe <= {WAIT_STAGES{1'b0}};
    end else begin
      peak_s2 <= peak_s1;
      peak_s3 <= peak_s2;
      peak_valid_pipe <= {peak_valid_pipe[WAIT_STAGES-2:0], peak_s3};
    end
  end

  always @(posedge clk) begin
    level_s2 <= level_s1;
    tmpl_s2 <= tmpl_s1;
    gd_s2 <= gd_s1;
    level_s3 <= level_s2;
    tmpl_s3 <= tmpl_s2;
    gd_s3 <= gd_s2;
    centre_s3 <= centre_s2;
    offset_s3 <= offset_s2;
    peak_wait_pipe <= {
      peak_wait_pipe[(WAIT_STAGES-1)*WAIT_W-1:0],
      neg_s3,
      den_s3 == {DIV_W{1'b0}},
      offset_s3,
      centre_s3,
      gd_s3,
      tmpl_s3,
      level_s3
    };
  end

  // Rounding to the nearest step, halves away from zero
  wire [WAIT_W-1:0] wait_out = peak_wait_pipe[(WAIT_STAGES-1)*WAIT_W+:WAIT_W];
  wire wait_neg = wait_out[WAIT_W-1];
  wire wait_den_zero = wait_out[WAIT_W-2];
  wire [WAIT_W-3:0] wait_fields = wait_out[WAIT_W-3:0];

  wire [MFB_FRAC_W-1:0] frac_round = {1'b0, frac_quot[FRAC_STEPS-1:1]} + {{(FRAC_STEPS - 1) {1'b0}}, frac_quot[0]};

  reg frac_neg_r;
  reg [MFB_FRAC_W-1:0] frac_mag_r;
  reg [WAIT_W-3:0] fields_r;
  reg peak_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_r <= 1'b0;
    end else begin
      peak_r <= peak_valid_pipe[WAIT_STAGES-1];
    end
  end

  always @(posedge clk) begin
    frac_neg_r <= wait_neg;
    frac_mag_r <= wait_den_zero ? {MFB_FRAC_W{1'b0}} : frac_round;
    fields_r   <= wait_fields;
  end

  // Wait for the tau template
  localparam LATE_W = 1 + MFB_FRAC_W + WAIT_W - 2;

  reg [LATE_STAGES-1:0] peak_late_valid_pipe;
  reg [LATE_STAGES*LATE_W-1:0] peak_late_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_late_valid_pipe <= {LATE_STAGES{1'b0}};
    end else begin
      peak_late_valid_pipe <= {peak_late_valid_pipe[LATE_STAGES-2:0], peak_r};
    end
  end

  always @(posedge clk) begin
    peak_late_pipe <= {
      peak_late_pipe[(LATE_STAGES-1)*LATE_W-1:0], frac_neg_r, frac_mag_r, fields_r
    };
  end

  // Signs and the tau estimate
  wire [LATE_W-1:0] late_out = peak_late_pipe[(LATE_STAGES-1)*LATE_W+:LATE_W];
  wire late_frac_neg = late_out[LATE_W-1];
  wire [MFB_FRAC_W-1:0] late_frac_mag = late_out[LATE_W-2-:MFB_FRAC_W];
  wire [MFB_LEVEL_W-1:0] fields_level = late_out[0+:MFB_LEVEL_W];
  wire [MFB_TMPL_W-1:0] fields_tmpl = late_out[MFB_LEVEL_W+:MFB_TMPL_W];
  wire [MFB_GD_W-1:0] fields_gd = late_out[MFB_LEVEL_W+MFB_TMPL_W+:MFB_GD_W];
  wire [MFB_SNR_W-1:0] fields_snr = late_out[MFB_LEVEL_W+MFB_TMPL_W+MFB_GD_W+:MFB_SNR_W];
  wire [MFB_OFFSET_W-1:0] fields_offset = late_out[MFB_LEVEL_W+MFB_TMPL_W+MFB_GD_W+MFB_SNR_W+:MFB_OFFSET_W];

  wire [TAU_LOG2_W-1:0] tau_log2 = MFB_TAU_LOG2[tau_state_s20*TAU_LOG2_W+:TAU_LOG2_W];
  wire [MFB_TAU8_W-1:0] tau_base = ({{(MFB_TAU8_W - MFB_LEVEL_W) {1'b0}}, fields_level} +
      {{(MFB_TAU8_W - TAU_LOG2_W) {1'b0}}, tau_log2}) << TAU8_FRAC;
  wire [MFB_TAU8_W-1:0] tau_refine_wide = {
    {(MFB_TAU8_W - TAU_REFINE_W) {tau_refine_s20[TAU_REFINE_W-1]}}, tau_refine_s20
  };

  // Shadow records, one per level and bank after the look-back in the record. Each slot updates its
  // level's record at the end of the pipeline, in slot order, once its peak's tau template is known.
  reg [(TAU_STAGE-1)*3-1:0] peak_flag_pipe;
  reg [2:0] flags_s1;
  reg [TAU_STAGE-1:0] peak_sat_pipe;

  always @(posedge clk) begin
    flags_s1 <= {slot_restart, slot_seed, look_run};
    peak_flag_pipe <= {peak_flag_pipe[(TAU_STAGE-2)*3-1:0], flags_s1};
    peak_sat_pipe <= {peak_sat_pipe[TAU_STAGE-2:0], slot_sat};
  end

  wire [SIDE_W-1:0] side_s20 = peak_side_pipe[(TAU_STAGE-1)*SIDE_W+:SIDE_W];
  wire slot_valid_s20 = side_s20[SIDE_VALID];
  wire slot_last_s20 = side_s20[SIDE_LAST];
  wire slot_bank_s20 = side_s20[SIDE_BANK];
  wire [MFB_LEVEL_W-1:0] slot_level_s20 = side_s20[MFB_POS_W+:MFB_LEVEL_W];
  wire [2:0] flags_s20 = peak_flag_pipe[(TAU_STAGE-2)*3+:3];
  wire restart_s20 = flags_s20[2];
  wire seed_s20 = flags_s20[1];
  wire run_s20 = flags_s20[0];
  wire peak_s20 = peak_late_valid_pipe[LATE_STAGES-1];

  wire [ENTRIES*SHADOW_W-1:0] shadow_all;
  wire [MFB_LEVEL_W:0] shadow_entry = slot_bank_s20 ? BANK1_ENTRY + {1'b0, slot_level_s20} :
      {1'b0, slot_level_s20};
  reg [SHADOW_W-1:0] shadow;

  always @* begin
    shadow = {SHADOW_W{1'b0}};
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      if (shadow_entry == entry_index[MFB_LEVEL_W:0]) begin
        shadow = shadow_all[entry_index*SHADOW_W+:SHADOW_W];
      end
    end
  end

  wire signed [MFB_SNR_W-1:0] shadow_snr = shadow[MFB_SNR_W-1:0];
  wire [COUNT_W-1:0] shadow_count = shadow[MFB_SNR_W+:COUNT_W];
  wire signed [MFB_SNR_W-1:0] peak_snr_s20 = fields_snr;
  wire shadow_known = run_s20 && (shadow_count != SHADOW_NONE);
  wire peak_unscattered = tau_state_s20 == 0;
  wire peak_shadowed = peak_s20 && !peak_unscattered && shadow_known &&
      (shadow_count <= SHADOW_WINDOW) && (shadow_snr >= peak_snr_s20);
  wire [COUNT_W-1:0] shadow_older = shadow_count + 1'b1;

  // A seed records nothing, an unscattered peak starts a record, and a record ages to none
  reg [SHADOW_W-1:0] shadow_next;

  always @* begin
    if (seed_s20) begin
      shadow_next = {SHADOW_NONE, {MFB_SNR_W{1'b0}}};
    end else if (peak_s20 && peak_unscattered) begin
      shadow_next = {{{(COUNT_W - 1) {1'b0}}, 1'b1}, peak_snr_s20};
    end else if (shadow_known && (shadow_older != SHADOW_NONE)) begin
      shadow_next = {shadow_older, shadow_snr};
    end else begin
      shadow_next = {SHADOW_NONE, {MFB_SNR_W{1'b0}}};
    end
  end

  mfb_level_bank #(
      .STATE_W    (SHADOW_W),
      .LEVEL_BEATS(MFB_CTX_PEAK_LEVEL_BEATS),
      .FIRST_BEAT (MFB_CTX_PEAK_BEAT),
      .FIRST_BIT  (STATE_W)
  ) u_shadow (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_slot_valid  (slot_valid_s20),
      .bank_slot_bank   (slot_bank_s20),
      .bank_slot_level  (slot_level_s20),
      .bank_slot_last   (slot_last_s20),
      .bank_slot_clear  (slot_valid_s20 && restart_s20),
      .bank_slot_next   (shadow_next),
      .ctx_ld_valid     (ctx_ld_valid),
      .ctx_ld_bank      (ctx_ld_bank),
      .ctx_ld_beat      (ctx_ld_beat),
      .ctx_ld_data      (ctx_ld_data),
      .ctx_wb_valid     (ctx_wb_valid),
      .ctx_wb_bank      (ctx_wb_bank),
      .ctx_wb_beat      (ctx_wb_beat),
      .bank_state_all   (shadow_all),
      .bank_wb_data     (shadow_wb_data),
      .bank_retire_valid(peak_retire_valid),
      .bank_retire_bank (peak_retire_bank)
  );

  // Candidates out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_cand_valid <= 1'b0;
    end else begin
      peak_cand_valid <= peak_s20;
    end
  end

  always @(posedge clk) begin
    peak_cand_level <= fields_level;
    peak_cand_offset <= fields_offset;
    peak_cand_frac <= late_frac_neg ? -late_frac_mag : late_frac_mag;
    peak_cand_tmpl <= fields_tmpl;
    peak_cand_snr <= fields_snr;
    peak_cand_gd <= fields_gd;
    peak_cand_sat <= peak_sat_pipe[TAU_STAGE-1];
    peak_cand_taus <= peak_shadowed ? {MFB_TAUS_W{1'b0}} : tau_state_s20;
    peak_cand_tau8   <= (peak_shadowed || peak_unscattered) ? {MFB_TAU8_W{1'b0}} : tau_base + tau_refine_wide;
  end

  assign peak_cnt_cand = peak_cand_valid;

  // Slots out, in step with the candidates they confirm
  wire [SIDE_W-1:0] side_out = peak_side_pipe[(LATENCY-1)*SIDE_W+:SIDE_W];

  assign peak_slot_valid = side_out[SIDE_VALID];
  assign peak_slot_first = side_out[SIDE_FIRST];
  assign peak_slot_last  = side_out[SIDE_LAST];
  assign peak_slot_bank  = side_out[SIDE_BANK];
  assign peak_slot_short = side_out[SIDE_SHORT];
  assign peak_slot_level = side_out[MFB_POS_W+:MFB_LEVEL_W];
  assign peak_slot_pos   = side_out[MFB_POS_W-1:0];
  assign peak_slot_desc  = peak_desc_q;

endmodule
