// Normalizer
//
// Every level sample is scaled by the baseline and reciprocal sigma that were loaded with its
// series (mfb_norm_scale), so nothing is buffered. Meanwhile we collect each level's 32 strided
// samples with their clip flags, and once a level is complete its clipped set goes to the
// statistics engine (median and sigma from the shared sorter) and the smoothed update, then to
// one of two dividers for the new reciprocal. New values go to a second set of per-bank
// registers, which only the writeback reads, so they never reach the scaling of the series that
// produced them.
module mfb_norm (
    clk,
    rst_n,
    regs_thr_bank0,
    regs_thr_bank1,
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
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_wb_valid,
    ctx_wb_bank,
    ctx_wb_beat,
    norm_wb_data,
    norm_retire_valid,
    norm_retire_bank,
    norm_slot_valid,
    norm_slot_level,
    norm_slot_pos,
    norm_slot_first,
    norm_slot_last,
    norm_slot_bank,
    norm_slot_desc,
    norm_slot_short,
    norm_slot_data,
    norm_idle
);

  `include "mfb_defs.vh"

  localparam X_W = MFB_LSAMP_W + MFB_STAT_FRAC;
  localparam SLOT_SPACE = 2 << MFB_LEVEL_W;
  localparam DIVIDERS = 2;
  localparam LEVEL_SPACE = 1 << MFB_LEVEL_W;
  localparam [LEVEL_SPACE-1:0] LEVELS_ABSENT = {LEVEL_SPACE{1'b1}} << MFB_LEVELS;
  localparam LOG_STRIDED = $clog2(MFB_STRIDED);
  localparam INDEX_W = LOG_STRIDED;
  localparam COUNT_W = LOG_STRIDED + 1;
  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};
  localparam [COUNT_W-1:0] CLIP_MAJORITY = MFB_STRIDED / 2;
  localparam [MFB_CTX_BEAT_W-1:0] FIRST_BEAT = MFB_CTX_NORM_BEAT;
  localparam [MFB_CTX_BEAT_W-1:0] END_BEAT = MFB_CTX_NORM_BEAT + MFB_LEVELS;

  input wire clk;
  input wire rst_n;
  // Only the clip, shift and floor fields concern the normalizer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_THR_W-1:0] regs_thr_bank0;
  input wire [MFB_THR_W-1:0] regs_thr_bank1;
  /* verilator lint_on UNUSEDSIGNAL */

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

  input wire ctx_ld_valid;
  input wire ctx_ld_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  // Only the low bits of the normalizer beats carry state
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_CTX_DATA_W-1:0] ctx_ld_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctx_wb_valid;
  input wire ctx_wb_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  output reg [MFB_CTX_DATA_W-1:0] norm_wb_data;
  output reg norm_retire_valid;
  output reg norm_retire_bank;

  output wire norm_slot_valid;
  output wire [MFB_LEVEL_W-1:0] norm_slot_level;
  output wire [MFB_POS_W-1:0] norm_slot_pos;
  output wire norm_slot_first;
  output wire norm_slot_last;
  output wire norm_slot_bank;
  output wire [MFB_DESC_W-1:0] norm_slot_desc;
  output wire norm_slot_short;
  output wire [MFB_NORM_W-1:0] norm_slot_data;
  output wire norm_idle;

  integer slot;
  integer elem;
  integer divider;
  genvar bank_index;
  genvar div_index;

  // Statistics loaded with each bank, indexed {level, bank}
  reg [MFB_STAT_W-1:0] load_baseline[0:SLOT_SPACE-1];
  reg [MFB_STAT_W-1:0] load_sigma[0:SLOT_SPACE-1];
  reg [MFB_RECIP_W-1:0] load_recip[0:SLOT_SPACE-1];

  // Statistics for the writeback
  reg [MFB_STAT_W-1:0] next_baseline[0:SLOT_SPACE-1];
  reg [MFB_STAT_W-1:0] next_sigma[0:SLOT_SPACE-1];
  reg [MFB_RECIP_W-1:0] next_recip[0:SLOT_SPACE-1];

  // Series state of each bank
  reg [1:0] bank_active;
  reg [1:0] bank_last_seen;
  reg [1:0] bank_seed;
  reg [1:0] bank_short;
  reg [MFB_CLIPK_W-1:0] bank_clipk[0:1];
  reg [MFB_SHIFT_W-1:0] bank_shift[0:1];
  reg [MFB_FLOOR_W-1:0] bank_floor[0:1];
  reg [MFB_RECIP_W-1:0] bank_floor_recip[0:1];
  reg [LEVEL_SPACE-1:0] bank_level_done[0:1];
  reg [1:0] bank_floor_done;

  // Reciprocal requests: one per level and bank, and the floor of each bank
  reg [SLOT_SPACE-1:0] recip_pending;
  reg [1:0] floor_pending;

  // Threshold bank of a new series
  wire first_cbank = dec_slot_desc[MFB_DESC_CBANK_BIT];
  wire [MFB_CLIPK_W-1:0] first_clipk = first_cbank ?
      regs_thr_bank1[MFB_THR_CLIPK_LSB+:MFB_CLIPK_W] : regs_thr_bank0[MFB_THR_CLIPK_LSB+:MFB_CLIPK_W];
  wire [MFB_SHIFT_W-1:0] first_shift = first_cbank ?
      regs_thr_bank1[MFB_THR_SHIFT_LSB+:MFB_SHIFT_W] : regs_thr_bank0[MFB_THR_SHIFT_LSB+:MFB_SHIFT_W];
  wire [MFB_FLOOR_W-1:0] first_floor_field = first_cbank ?
      regs_thr_bank1[MFB_THR_FLOOR_LSB+:MFB_FLOOR_W] : regs_thr_bank0[MFB_THR_FLOOR_LSB+:MFB_FLOOR_W];
  wire [MFB_FLOOR_W-1:0] first_floor = (first_floor_field == 0) ? 1 : first_floor_field;
  wire first_seed = dec_slot_desc[MFB_DESC_VERDICT_LSB+:2] == MFB_VERDICT_SEED;

  // Context load
  wire load_hit = ctx_ld_valid && (ctx_ld_beat >= FIRST_BEAT) && (ctx_ld_beat < END_BEAT);
  wire [MFB_LEVEL_W-1:0] load_level = ctx_ld_beat[MFB_LEVEL_W-1:0] - FIRST_BEAT[MFB_LEVEL_W-1:0];

  always @(posedge clk) begin
    if (load_hit) begin
      load_baseline[{load_level, ctx_ld_bank}] <= ctx_ld_data[31:0];
      load_sigma[{load_level, ctx_ld_bank}] <= ctx_ld_data[63:32];
      load_recip[{load_level, ctx_ld_bank}] <= ctx_ld_data[64+:MFB_RECIP_W];
    end
  end

  // Series parameters, taken when the first slot arrives
  generate
    for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin : g_bank
      always @(posedge clk) begin
        if (dec_slot_valid && dec_slot_first && (dec_slot_bank == bank_index)) begin
          bank_clipk[bank_index] <= first_clipk;
          bank_shift[bank_index] <= first_shift;
          bank_floor[bank_index] <= first_floor;
        end
      end
    end
  endgenerate

  // The clip factor of each slot is registered beside its statistics, with the new series'
  // factor on a first slot, so the k-sigma sums start from a flop
  reg [MFB_CLIPK_W-1:0] collect_clipk_s1;

  always @(posedge clk) begin
    if (dec_slot_valid && dec_slot_first) begin
      collect_clipk_s1 <= first_clipk;
    end else begin
      collect_clipk_s1 <= bank_clipk[dec_slot_bank];
    end
  end

  // Scaling, with the statistics of each slot looked up in its own clock. A bank is loaded
  // only while it is free, so reading it a clock ahead of the offset stage changes nothing.
  wire [MFB_LEVEL_W:0] scale_slot_s0 = {dec_slot_level, dec_slot_bank};
  wire scale_valid_s1;
  wire [MFB_LEVEL_W-1:0] scale_level_s1;
  wire [MFB_POS_W-1:0] scale_pos_s1;
  wire scale_bank_s1;
  wire [X_W-1:0] scale_x_s1;
  wire [MFB_STAT_W-1:0] scale_baseline_s1;
  wire [MFB_STAT_W-1:0] scale_sigma_s1;
  wire scale_busy;

  mfb_norm_scale u_scale (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_slot_valid   (dec_slot_valid),
      .dec_slot_level   (dec_slot_level),
      .dec_slot_pos     (dec_slot_pos),
      .dec_slot_first   (dec_slot_first),
      .dec_slot_last    (dec_slot_last),
      .dec_slot_bank    (dec_slot_bank),
      .dec_slot_desc    (dec_slot_desc),
      .dec_slot_short   (dec_slot_short),
      .dec_slot_pad     (dec_slot_pad),
      .dec_slot_data    (dec_slot_data),
      .scale_baseline_s0(load_baseline[scale_slot_s0]),
      .scale_sigma_s0   (load_sigma[scale_slot_s0]),
      .scale_recip_s0   (load_recip[scale_slot_s0]),
      .scale_seed_s1    (bank_seed[scale_bank_s1]),
      .scale_valid_s1   (scale_valid_s1),
      .scale_level_s1   (scale_level_s1),
      .scale_pos_s1     (scale_pos_s1),
      .scale_bank_s1    (scale_bank_s1),
      .scale_x_s1       (scale_x_s1),
      .scale_baseline_s1(scale_baseline_s1),
      .scale_sigma_s1   (scale_sigma_s1),
      .scale_busy       (scale_busy),
      .norm_slot_valid  (norm_slot_valid),
      .norm_slot_level  (norm_slot_level),
      .norm_slot_pos    (norm_slot_pos),
      .norm_slot_first  (norm_slot_first),
      .norm_slot_last   (norm_slot_last),
      .norm_slot_bank   (norm_slot_bank),
      .norm_slot_desc   (norm_slot_desc),
      .norm_slot_short  (norm_slot_short),
      .norm_slot_data   (norm_slot_data)
  );

  // Strided collection
  wire collect_valid_s4;
  wire collect_bank_s4;
  wire [MFB_LEVEL_W-1:0] collect_level_s4;
  wire [INDEX_W-1:0] collect_index_s4;
  wire collect_busy;
  reg [MFB_LEVEL_W-1:0] launch_level_s5;
  wire [MFB_STRIDED*X_W-1:0] launch_x_s5;
  wire [MFB_STRIDED-1:0] launch_above_s5;
  wire [MFB_STRIDED-1:0] launch_below_s5;
  wire [COUNT_W-1:0] launch_count_above_s5;
  wire [COUNT_W-1:0] launch_count_below_s5;
  wire [X_W-1:0] launch_low_s5;
  wire [X_W-1:0] launch_high_s5;

  mfb_norm_collect u_collect (
      .clk                  (clk),
      .rst_n                (rst_n),
      .scale_valid_s1       (scale_valid_s1),
      .scale_bank_s1        (scale_bank_s1),
      .scale_level_s1       (scale_level_s1),
      .scale_pos_s1         (scale_pos_s1),
      .collect_x_s1         (scale_x_s1),
      .collect_baseline_s1  (scale_baseline_s1),
      .collect_sigma_s1     (scale_sigma_s1),
      .collect_clipk_s1     (collect_clipk_s1),
      .collect_valid_s4     (collect_valid_s4),
      .collect_bank_s4      (collect_bank_s4),
      .collect_level_s4     (collect_level_s4),
      .collect_index_s4     (collect_index_s4),
      .collect_busy         (collect_busy),
      .launch_level_s5      (launch_level_s5),
      .launch_x_s5          (launch_x_s5),
      .launch_above_s5      (launch_above_s5),
      .launch_below_s5      (launch_below_s5),
      .launch_count_above_s5(launch_count_above_s5),
      .launch_count_below_s5(launch_count_below_s5),
      .launch_low_s5        (launch_low_s5),
      .launch_high_s5       (launch_high_s5)
  );

  // Launch a complete level into the statistics engine
  reg launch_valid_s5;
  reg launch_bank_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid_s5 <= 1'b0;
    end else begin
      launch_valid_s5 <= collect_valid_s4 && (collect_index_s4 == LAST_INDEX);
    end
  end

  always @(posedge clk) begin
    launch_bank_s5  <= collect_bank_s4;
    launch_level_s5 <= collect_level_s4;
  end

  // A level is clipped unless k is zero, the block is a seed, or more than half of the set
  // lies beyond one limit, which lets the baseline follow a step
  wire launch_clip_s5 = !bank_seed[launch_bank_s5] && (bank_clipk[launch_bank_s5] != 0) &&
      (launch_count_above_s5 <= CLIP_MAJORITY) && (launch_count_below_s5 <= CLIP_MAJORITY);

  reg stats_in_valid;
  reg stats_in_bank;
  reg [MFB_LEVEL_W-1:0] stats_in_level;
  reg [MFB_STRIDED*X_W-1:0] stats_in_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_in_valid <= 1'b0;
    end else begin
      stats_in_valid <= launch_valid_s5;
    end
  end

  always @(posedge clk) begin
    stats_in_bank  <= launch_bank_s5;
    stats_in_level <= launch_level_s5;
    for (elem = 0; elem < MFB_STRIDED; elem = elem + 1) begin
      if (launch_clip_s5 && launch_above_s5[elem]) begin
        stats_in_data[elem*X_W+:X_W] <= launch_high_s5;
      end else if (launch_clip_s5 && launch_below_s5[elem]) begin
        stats_in_data[elem*X_W+:X_W] <= launch_low_s5;
      end else begin
        stats_in_data[elem*X_W+:X_W] <= launch_x_s5[elem*X_W+:X_W];
      end
    end
  end

  wire stats_out_valid;
  wire stats_out_bank;
  wire [MFB_LEVEL_W-1:0] stats_out_level;
  wire [X_W-1:0] stats_out_median;
  wire [X_W:0] stats_out_sigma;
  wire stats_busy;

  mfb_norm_stats #(
      .X_W(X_W)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .stats_in_valid  (stats_in_valid),
      .stats_in_bank   (stats_in_bank),
      .stats_in_level  (stats_in_level),
      .stats_in_data   (stats_in_data),
      .stats_out_valid (stats_out_valid),
      .stats_out_bank  (stats_out_bank),
      .stats_out_level (stats_out_level),
      .stats_out_median(stats_out_median),
      .stats_out_sigma (stats_out_sigma),
      .stats_busy      (stats_busy)
  );

  // Smoothed update
  wire [MFB_LEVEL_W:0] update_slot_u0 = {stats_out_level, stats_out_bank};
  wire update_valid_u4;
  wire update_bank_u4;
  wire [MFB_LEVEL_W-1:0] update_level_u4;
  wire [MFB_STAT_W-1:0] update_new_baseline_u4;
  wire [MFB_STAT_W-1:0] update_new_sigma_u4;
  wire update_busy;

  mfb_norm_update u_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .stats_out_valid       (stats_out_valid),
      .stats_out_bank        (stats_out_bank),
      .stats_out_level       (stats_out_level),
      .stats_out_median      (stats_out_median),
      .stats_out_sigma       (stats_out_sigma),
      .update_seed_u0        (bank_seed[stats_out_bank]),
      .update_shift_u0       (bank_shift[stats_out_bank]),
      .update_baseline_u0    (load_baseline[update_slot_u0]),
      .update_sigma_u0       (load_sigma[update_slot_u0]),
      .update_valid_u4       (update_valid_u4),
      .update_bank_u4        (update_bank_u4),
      .update_level_u4       (update_level_u4),
      .update_new_baseline_u4(update_new_baseline_u4),
      .update_new_sigma_u4   (update_new_sigma_u4),
      .update_busy           (update_busy)
  );

  // Floor and store
  wire [MFB_LEVEL_W:0] update_slot_u4 = {update_level_u4, update_bank_u4};
  wire [MFB_STAT_W-1:0] update_floor_u4 = {
    {(MFB_STAT_W - MFB_FLOOR_W) {1'b0}}, bank_floor[update_bank_u4]
  };

  always @(posedge clk) begin
    if (update_valid_u4) begin
      next_baseline[update_slot_u4] <= update_new_baseline_u4;
      next_sigma[update_slot_u4] <= (update_new_sigma_u4 < update_floor_u4) ? update_floor_u4 :
          update_new_sigma_u4;
    end
  end

  // Two shared dividers, because every level of a block completes near its end and the
  // reciprocals would otherwise queue. A request goes to the first free divider, lowest
  // request first, floors before levels.
  reg div_pick_any;
  reg div_pick_floor;
  reg div_pick_bank;
  reg [MFB_LEVEL_W:0] div_pick_slot;
  reg [DIVIDERS-1:0] div_target_floor;
  reg [DIVIDERS-1:0] div_target_bank;
  reg [MFB_LEVEL_W:0] div_target_slot[0:DIVIDERS-1];
  wire [DIVIDERS-1:0] div_running;
  wire [DIVIDERS-1:0] div_done;
  wire [MFB_RECIP_W-1:0] div_quotient[0:DIVIDERS-1];
  wire [DIVIDERS-1:0] div_free = ~div_running & ~div_done;
  wire div_busy = !(|div_free);
  wire div_start = div_pick_any && !div_busy;
  wire [DIVIDERS-1:0] div_launch = {div_start && !div_free[0], div_start && div_free[0]};

  always @(*) begin
    div_pick_any   = 1'b0;
    div_pick_floor = 1'b0;
    div_pick_bank  = 1'b0;
    div_pick_slot  = {(MFB_LEVEL_W + 1) {1'b0}};
    for (slot = SLOT_SPACE - 1; slot >= 0; slot = slot - 1) begin
      if (recip_pending[slot]) begin
        div_pick_any  = 1'b1;
        div_pick_slot = slot[MFB_LEVEL_W:0];
        div_pick_bank = slot[0];
      end
    end
    for (slot = 1; slot >= 0; slot = slot - 1) begin
      if (floor_pending[slot]) begin
        div_pick_any   = 1'b1;
        div_pick_floor = 1'b1;
        div_pick_bank  = slot[0];
      end
    end
  end

  wire [MFB_STAT_W-1:0] div_divisor = div_pick_floor ?
      {{(MFB_STAT_W - MFB_FLOOR_W) {1'b0}}, bank_floor[div_pick_bank]} : next_sigma[div_pick_slot];

  generate
    for (div_index = 0; div_index < DIVIDERS; div_index = div_index + 1) begin : g_div
      mfb_norm_div u_div (
          .clk         (clk),
          .rst_n       (rst_n),
          .div_start   (div_launch[div_index]),
          .div_divisor (div_divisor),
          .div_busy    (div_running[div_index]),
          .div_done    (div_done[div_index]),
          .div_quotient(div_quotient[div_index])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (divider = 0; divider < DIVIDERS; divider = divider + 1) begin
      if (div_launch[divider]) begin
        div_target_floor[divider] <= div_pick_floor;
        div_target_bank[divider]  <= div_pick_bank;
        div_target_slot[divider]  <= div_pick_slot;
      end
      if (div_done[divider] && !div_target_floor[divider]) begin
        next_recip[div_target_slot[divider]] <= div_quotient[divider];
      end
      if (div_done[divider] && div_target_floor[divider]) begin
        bank_floor_recip[div_target_bank[divider]] <= div_quotient[divider];
      end
    end
  end

  // Bank life cycle: start, last slot, work done, retire
  reg retire_pick_any;
  reg retire_pick_bank;

  always @(*) begin
    retire_pick_any  = 1'b0;
    retire_pick_bank = 1'b0;
    for (slot = 1; slot >= 0; slot = slot - 1) begin
      if (bank_active[slot] && bank_last_seen[slot] && (&bank_level_done[slot]) &&
          bank_floor_done[slot]) begin
        retire_pick_any  = 1'b1;
        retire_pick_bank = slot[0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active <= 2'b00;
      bank_last_seen <= 2'b00;
      bank_seed <= 2'b00;
      bank_short <= 2'b00;
      bank_level_done[0] <= LEVELS_ABSENT;
      bank_level_done[1] <= LEVELS_ABSENT;
      bank_floor_done <= 2'b00;
      recip_pending <= {SLOT_SPACE{1'b0}};
      floor_pending <= 2'b00;
      norm_retire_valid <= 1'b0;
      norm_retire_bank <= 1'b0;
    end else begin
      norm_retire_valid <= 1'b0;

      if (retire_pick_any) begin
        bank_active[retire_pick_bank] <= 1'b0;
        norm_retire_valid <= 1'b1;
        norm_retire_bank <= retire_pick_bank;
      end

      if (dec_slot_valid && dec_slot_first) begin
        bank_active[dec_slot_bank] <= 1'b1;
        bank_last_seen[dec_slot_bank] <= 1'b0;
        bank_seed[dec_slot_bank] <= first_seed;
        bank_short[dec_slot_bank] <= 1'b0;
        bank_level_done[dec_slot_bank] <= LEVELS_ABSENT;
        bank_floor_done[dec_slot_bank] <= 1'b0;
        floor_pending[dec_slot_bank] <= 1'b1;
      end

      if (dec_slot_valid && dec_slot_last) begin
        bank_last_seen[dec_slot_bank] <= 1'b1;
        bank_short[dec_slot_bank] <= dec_slot_short;
      end

      if (update_valid_u4) begin
        recip_pending[update_slot_u4] <= 1'b1;
      end

      if (div_start && div_pick_floor) begin
        floor_pending[div_pick_bank] <= 1'b0;
      end

      if (div_start && !div_pick_floor) begin
        recip_pending[div_pick_slot] <= 1'b0;
      end

      for (divider = 0; divider < DIVIDERS; divider = divider + 1) begin
        if (div_done[divider] && div_target_floor[divider]) begin
          bank_floor_done[div_target_bank[divider]] <= 1'b1;
        end

        if (div_done[divider] && !div_target_floor[divider]) begin
          bank_level_done[div_target_bank[divider]][div_target_slot[divider][MFB_LEVEL_W:1]] <= 1'b1;
        end
      end
    end
  end

  // Writeback: the loaded values for a short block, the floor for a short seed block
  wire wb_hit = ctx_wb_valid && (ctx_wb_beat >= FIRST_BEAT) && (ctx_wb_beat < END_BEAT);
  wire [MFB_LEVEL_W-1:0] wb_level = ctx_wb_beat[MFB_LEVEL_W-1:0] - FIRST_BEAT[MFB_LEVEL_W-1:0];
  wire [MFB_LEVEL_W:0] wb_slot = {wb_level, ctx_wb_bank};
  wire [MFB_STAT_W-1:0] wb_floor = {{(MFB_STAT_W - MFB_FLOOR_W) {1'b0}}, bank_floor[ctx_wb_bank]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_wb_data <= {MFB_CTX_DATA_W{1'b0}};
    end else if (!wb_hit) begin
      norm_wb_data <= {MFB_CTX_DATA_W{1'b0}};
    end else if (bank_short[ctx_wb_bank] && bank_seed[ctx_wb_bank]) begin
      norm_wb_data <= {
        {(MFB_CTX_DATA_W - 64 - MFB_RECIP_W) {1'b0}},
        bank_floor_recip[ctx_wb_bank],
        wb_floor,
        {MFB_STAT_W{1'b0}}
      };
    end else if (bank_short[ctx_wb_bank]) begin
      norm_wb_data <= {
        {(MFB_CTX_DATA_W - 64 - MFB_RECIP_W) {1'b0}},
        load_recip[wb_slot],
        load_sigma[wb_slot],
        load_baseline[wb_slot]
      };
    end else begin
      norm_wb_data <= {
        {(MFB_CTX_DATA_W - 64 - MFB_RECIP_W) {1'b0}},
        next_recip[wb_slot],
        next_sigma[wb_slot],
        next_baseline[wb_slot]
      };
    end
  end

  assign norm_idle = !dec_slot_valid && !scale_busy && !collect_busy && !launch_valid_s5 &&
      !stats_in_valid && !stats_busy && !update_busy && (div_running == 0) && (div_done == 0) &&
      (recip_pending == 0) && (floor_pending == 0) && (bank_active == 2'b00);

endmodule
