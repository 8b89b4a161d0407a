// Matched-filter bank
//
// Every slot shifts its normalized sample into its level's history in the series' context bank, and
// the whole window of taps is registered. The unscattered templates fold their symmetric taps with a
// pre-adder. Every used tap is multiplied over two stages, as three partial products of six-bit
// slices of the sample and then their sum, and each template sums its products in a pipelined adder
// tree. The sum is scaled to S/N in Q8 and saturated, and the group delays of the
// block set's coefficient bank travel with every slot.
module mfb_fir (
    clk,
    rst_n,
    regs_coef_wr_valid,
    regs_coef_wr_bank,
    regs_coef_wr_addr,
    regs_coef_wr_data,
    regs_coef_rd_valid,
    regs_coef_rd_bank,
    regs_coef_rd_addr,
    fir_coef_rd_data,
    norm_slot_valid,
    norm_slot_level,
    norm_slot_pos,
    norm_slot_first,
    norm_slot_last,
    norm_slot_bank,
    norm_slot_desc,
    norm_slot_short,
    norm_slot_data,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_wb_valid,
    ctx_wb_bank,
    ctx_wb_beat,
    fir_wb_data,
    fir_retire_valid,
    fir_retire_bank,
    fir_slot_valid,
    fir_slot_level,
    fir_slot_pos,
    fir_slot_first,
    fir_slot_last,
    fir_slot_bank,
    fir_slot_desc,
    fir_slot_short,
    fir_slot_y,
    fir_slot_gd,
    fir_slot_sat
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // coefficient window
  input wire regs_coef_wr_valid;
  input wire regs_coef_wr_bank;
  input wire [8:0] regs_coef_wr_addr;
  input wire [MFB_COEF_W-1:0] regs_coef_wr_data;
  input wire regs_coef_rd_valid;
  input wire regs_coef_rd_bank;
  input wire [8:0] regs_coef_rd_addr;
  output reg [MFB_COEF_W-1:0] fir_coef_rd_data;

  // slots in
  input wire norm_slot_valid;
  input wire [MFB_LEVEL_W-1:0] norm_slot_level;
  input wire [MFB_POS_W-1:0] norm_slot_pos;
  input wire norm_slot_first;
  input wire norm_slot_last;
  input wire norm_slot_bank;
  input wire [MFB_DESC_W-1:0] norm_slot_desc;
  input wire norm_slot_short;
  input wire [MFB_NORM_W-1:0] norm_slot_data;

  // context load and writeback
  input wire ctx_ld_valid;
  input wire ctx_ld_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  input wire [MFB_CTX_DATA_W-1:0] ctx_ld_data;
  input wire ctx_wb_valid;
  input wire ctx_wb_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  output wire [MFB_CTX_DATA_W-1:0] fir_wb_data;
  output wire fir_retire_valid;
  output wire fir_retire_bank;

  // slots out
  output wire fir_slot_valid;
  output wire [MFB_LEVEL_W-1:0] fir_slot_level;
  output wire [MFB_POS_W-1:0] fir_slot_pos;
  output wire fir_slot_first;
  output wire fir_slot_last;
  output wire fir_slot_bank;
  output wire [MFB_DESC_W-1:0] fir_slot_desc;
  output wire fir_slot_short;
  output reg [MFB_Y_W-1:0] fir_slot_y;
  output reg [MFB_GDV_W-1:0] fir_slot_gd;
  output wire fir_slot_sat;

  // Sizes
  localparam ENTRIES = 2 * MFB_LEVELS;
  localparam HIST_W = MFB_HIST * MFB_NORM_W;
  localparam WINDOW_W = MFB_TAPS * MFB_NORM_W;
  localparam HALF = MFB_TAPS / 2;
  localparam FOLDED = 2;
  localparam PRE_W = MFB_NORM_W + 1;
  localparam PROD_W = MFB_COEF_W + PRE_W;
  localparam TREE_DEPTH = $clog2(MFB_TAPS);
  localparam SUM_W = PROD_W + TREE_DEPTH;
  localparam SLICE = 6;
  localparam SLICE_PROD_W = MFB_COEF_W + SLICE + 1;
  localparam HIGH_PROD_W = PROD_W - 2 * SLICE;
  localparam SCALED_W = SUM_W - MFB_COEF_FRAC;
  localparam COEF_TAPS = MFB_TEMPLATES * MFB_TAPS;
  localparam COEF_BANK_W = COEF_TAPS * MFB_COEF_W;
  localparam TAP_ADDR_W = 5;
  localparam TMPL_ADDR_LSB = 5;
  localparam GD_SELECT_BIT = 8;
  localparam [MFB_LEVEL_W:0] BANK1_ENTRY = MFB_LEVELS;

  // Side band: valid, first, last, bank, short, cbank, level, pos
  localparam SIDE_W = 6 + MFB_LEVEL_W + MFB_POS_W;
  localparam SIDE_VALID = SIDE_W - 1;
  localparam SIDE_FIRST = SIDE_W - 2;
  localparam SIDE_LAST = SIDE_W - 3;
  localparam SIDE_BANK = SIDE_W - 4;
  localparam SIDE_SHORT = SIDE_W - 5;
  localparam SIDE_CBANK = SIDE_W - 6;
  localparam LATENCY = 5 + TREE_DEPTH;

  localparam signed [SCALED_W-1:0] SNR_MAX = (1 <<< (MFB_SNR_W - 1)) - 1;
  localparam signed [SCALED_W-1:0] SNR_MIN = -(1 <<< (MFB_SNR_W - 1));

  integer index;

  // Series state captured at the first slot
  reg fir_cbank_q;
  reg [MFB_DESC_W-1:0] fir_desc_q;

  wire slot_cbank = norm_slot_first ? norm_slot_desc[MFB_DESC_CBANK_BIT] : fir_cbank_q;
  wire [1:0] slot_verdict = norm_slot_desc[MFB_DESC_VERDICT_LSB+:2];
  wire slot_clear = norm_slot_valid && norm_slot_first && (slot_verdict != MFB_VERDICT_CONT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_cbank_q <= 1'b0;
      fir_desc_q  <= {MFB_DESC_W{1'b0}};
    end else if (norm_slot_valid && norm_slot_first) begin
      fir_cbank_q <= norm_slot_desc[MFB_DESC_CBANK_BIT];
      fir_desc_q  <= norm_slot_desc;
    end
  end

  // Delay lines, one per context bank and level. A gap or seed block clears every level of its
  // bank on its first slot, and that slot filters against the cleared history in the same clock.
  wire [ENTRIES*HIST_W-1:0] hist_all;
  wire [MFB_LEVEL_W:0] slot_entry = norm_slot_bank ? BANK1_ENTRY + {1'b0, norm_slot_level} :
      {1'b0, norm_slot_level};
  reg [HIST_W-1:0] slot_hist;
  integer entry_index;

  always @* begin
    slot_hist = {HIST_W{1'b0}};
    for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
      if (!slot_clear && (slot_entry == entry_index[MFB_LEVEL_W:0])) begin
        slot_hist = hist_all[entry_index*HIST_W+:HIST_W];
      end
    end
  end

  wire [WINDOW_W-1:0] slot_window = {slot_hist, norm_slot_data};

  mfb_level_bank #(
      .STATE_W    (HIST_W),
      .LEVEL_BEATS(MFB_CTX_FIR_LEVEL_BEATS),
      .FIRST_BEAT (MFB_CTX_FIR_BEAT)
  ) u_hist (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_slot_valid  (norm_slot_valid),
      .bank_slot_bank   (norm_slot_bank),
      .bank_slot_level  (norm_slot_level),
      .bank_slot_last   (norm_slot_last),
      .bank_slot_clear  (slot_clear),
      .bank_slot_next   (slot_window[HIST_W-1:0]),
      .ctx_ld_valid     (ctx_ld_valid),
      .ctx_ld_bank      (ctx_ld_bank),
      .ctx_ld_beat      (ctx_ld_beat),
      .ctx_ld_data      (ctx_ld_data),
      .ctx_wb_valid     (ctx_wb_valid),
      .ctx_wb_bank      (ctx_wb_bank),
      .ctx_wb_beat      (ctx_wb_beat),
      .bank_state_all   (hist_all),
      .bank_wb_data     (fir_wb_data),
      .bank_retire_valid(fir_retire_valid),
      .bank_retire_bank (fir_retire_bank)
  );

  // Coefficient and group delay banks
  wire coef_wr_tap = regs_coef_wr_valid && !regs_coef_wr_addr[GD_SELECT_BIT];
  wire coef_wr_gd = regs_coef_wr_valid && regs_coef_wr_addr[GD_SELECT_BIT];
  wire [MFB_TMPL_W-1:0] coef_wr_tmpl = regs_coef_wr_addr[TMPL_ADDR_LSB+:MFB_TMPL_W];
  wire [TAP_ADDR_W-1:0] coef_wr_tap_index = regs_coef_wr_addr[TAP_ADDR_W-1:0];
  wire [2*COEF_BANK_W-1:0] coef_bank;
  wire [2*MFB_GDV_W-1:0] gd_bank;

  genvar bank;
  genvar tmpl;
  genvar tap;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_coef_bank
      for (tmpl = 0; tmpl < MFB_TEMPLATES; tmpl = tmpl + 1) begin : g_tmpl
        reg [MFB_GD_W-1:0] gd_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            gd_q <= {MFB_GD_W{1'b0}};
          end else if (coef_wr_gd && (regs_coef_wr_bank == bank) && (coef_wr_tmpl == tmpl)) begin
            gd_q <= regs_coef_wr_data[MFB_GD_W-1:0];
          end
        end

        assign gd_bank[(bank*MFB_TEMPLATES+tmpl)*MFB_GD_W+:MFB_GD_W] = gd_q;

        for (tap = 0; tap < MFB_TAPS; tap = tap + 1) begin : g_tap
          reg [MFB_COEF_W-1:0] coef_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              coef_q <= {MFB_COEF_W{1'b0}};
            end else if (coef_wr_tap && (regs_coef_wr_bank == bank) && (coef_wr_tmpl == tmpl) &&
                         (coef_wr_tap_index == tap)) begin
              coef_q <= regs_coef_wr_data;
            end
          end

          assign coef_bank[((bank*MFB_TEMPLATES+tmpl)*MFB_TAPS+tap)*MFB_COEF_W+:MFB_COEF_W] = coef_q;
        end
      end
    end
  endgenerate

  // Coefficient window read, one clock later
  wire [MFB_TMPL_W-1:0] coef_rd_tmpl = regs_coef_rd_addr[TMPL_ADDR_LSB+:MFB_TMPL_W];
  wire [TAP_ADDR_W-1:0] coef_rd_tap = regs_coef_rd_addr[TAP_ADDR_W-1:0];
  reg [MFB_COEF_W-1:0] coef_rd_next;

  integer bank_index;
  integer tmpl_index;
  integer tap_index;

  always @* begin
    coef_rd_next = {MFB_COEF_W{1'b0}};
    for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin
      for (tmpl_index = 0; tmpl_index < MFB_TEMPLATES; tmpl_index = tmpl_index + 1) begin
        if (regs_coef_rd_bank == bank_index[0] && coef_rd_tmpl == tmpl_index[MFB_TMPL_W-1:0]) begin
          if (regs_coef_rd_addr[GD_SELECT_BIT]) begin
            coef_rd_next[MFB_GD_W-1:0] = gd_bank[(bank_index*MFB_TEMPLATES+tmpl_index)*MFB_GD_W+:MFB_GD_W];
          end else begin
            for (tap_index = 0; tap_index < MFB_TAPS; tap_index = tap_index + 1) begin
              if (coef_rd_tap == tap_index[TAP_ADDR_W-1:0]) begin
                coef_rd_next = coef_bank[((bank_index*MFB_TEMPLATES+tmpl_index)*MFB_TAPS+tap_index)*
                    MFB_COEF_W+:MFB_COEF_W];
              end
            end
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_coef_rd_data <= {MFB_COEF_W{1'b0}};
    end else if (regs_coef_rd_valid) begin
      fir_coef_rd_data <= coef_rd_next;
    end
  end

  // Side band pipeline
  reg [LATENCY*SIDE_W-1:0] fir_side_pipe;
  wire [SIDE_W-1:0] slot_side = {
    norm_slot_valid,
    norm_slot_first,
    norm_slot_last,
    norm_slot_bank,
    norm_slot_short,
    slot_cbank,
    norm_slot_level,
    norm_slot_pos
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fir_side_pipe <= {(LATENCY * SIDE_W) {1'b0}};
    end else begin
      fir_side_pipe <= {fir_side_pipe[(LATENCY-1)*SIDE_W-1:0], slot_side};
    end
  end

  wire cbank_s2 = fir_side_pipe[1*SIDE_W+SIDE_CBANK];
  wire cbank_out = fir_side_pipe[(LATENCY-2)*SIDE_W+SIDE_CBANK];
  wire [SIDE_W-1:0] side_out = fir_side_pipe[(LATENCY-1)*SIDE_W+:SIDE_W];

  // Window
  reg [WINDOW_W-1:0] window_s1;

  always @(posedge clk) begin
    window_s1 <= slot_window;
  end

  // Rail flag: some sample of the window sits at a rail of the normalizer's clamp
  localparam [MFB_NORM_W-1:0] RAIL_HIGH = {1'b0, {(MFB_NORM_W - 1) {1'b1}}};
  localparam [MFB_NORM_W-1:0] RAIL_LOW = {1'b1, {(MFB_NORM_W - 1) {1'b0}}};
  reg window_rail;
  reg [LATENCY-2:0] rail_pipe;
  integer rail_index;

  always @* begin
    window_rail = 1'b0;
    for (rail_index = 0; rail_index < MFB_TAPS; rail_index = rail_index + 1) begin
      window_rail = window_rail || (window_s1[rail_index*MFB_NORM_W+:MFB_NORM_W] == RAIL_HIGH) ||
          (window_s1[rail_index*MFB_NORM_W+:MFB_NORM_W] == RAIL_LOW);
    end
  end

  always @(posedge clk) begin
    rail_pipe <= {rail_pipe[LATENCY-3:0], window_rail};
  end

  // Pre-adders of the folded templates
  reg [  WINDOW_W-1:0] window_s2;
  reg [HALF*PRE_W-1:0] folded_s2;

  genvar pair;
  generate
    for (pair = 0; pair < HALF; pair = pair + 1) begin : g_fold
      wire signed [MFB_NORM_W-1:0] near_tap = window_s1[pair*MFB_NORM_W+:MFB_NORM_W];

      if (pair == HALF - 1) begin : g_centre
        always @(posedge clk) begin
          folded_s2[pair*PRE_W+:PRE_W] <= {near_tap[MFB_NORM_W-1], near_tap};
        end
      end else begin : g_pair
        wire signed [MFB_NORM_W-1:0] far_tap = window_s1[(MFB_TAPS-2-pair)*MFB_NORM_W+:MFB_NORM_W];

        always @(posedge clk) begin
          folded_s2[pair*PRE_W+:PRE_W] <= {near_tap[MFB_NORM_W-1], near_tap} +
              {far_tap[MFB_NORM_W-1], far_tap};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    window_s2 <= window_s1;
  end

  // Products and adder trees
  // A whole 12 by 17 bit multiply does not fit in one clock, so the sample is cut into two six-bit
  // slices and a signed top, and their three partial products are registered and then summed.
  wire [MFB_TEMPLATES*SUM_W-1:0] sum_all;

  generate
    for (tmpl = 0; tmpl < MFB_TEMPLATES; tmpl = tmpl + 1) begin : g_filter
      reg [MFB_TAPS*PROD_W-1:0] product_s4;

      for (tap = 0; tap < MFB_TAPS; tap = tap + 1) begin : g_product
        if ((tmpl >= FOLDED) || (tap < HALF)) begin : g_used
          localparam SAMPLE_W = (tmpl >= FOLDED) ? MFB_NORM_W : PRE_W;

          wire signed [MFB_COEF_W-1:0] coef = cbank_s2 ?
              coef_bank[(COEF_TAPS+tmpl*MFB_TAPS+tap)*MFB_COEF_W+:MFB_COEF_W] :
              coef_bank[(tmpl*MFB_TAPS+tap)*MFB_COEF_W+:MFB_COEF_W];
          wire [SAMPLE_W-1:0] sample;

          if (tmpl >= FOLDED) begin : g_direct
            assign sample = window_s2[tap*MFB_NORM_W+:MFB_NORM_W];
          end else begin : g_folded
            assign sample = folded_s2[tap*PRE_W+:PRE_W];
          end

          // The two lower slices are unsigned, so each gets a zero sign bit
          wire signed [SAMPLE_W-2*SLICE-1:0] slice_high = sample[SAMPLE_W-1:2*SLICE];
          wire signed [SLICE:0] slice_middle = {1'b0, sample[2*SLICE-1:SLICE]};
          wire signed [SLICE:0] slice_low = {1'b0, sample[SLICE-1:0]};
          reg [HIGH_PROD_W-1:0] high_s3;
          reg [SLICE_PROD_W-1:0] middle_s3;
          reg [SLICE_PROD_W-1:0] low_s3;

          always @(posedge clk) begin
            high_s3   <= coef * slice_high;
            middle_s3 <= coef * slice_middle;
            low_s3    <= coef * slice_low;
          end

          wire [PROD_W-1:0] high_term = {high_s3, {(2 * SLICE) {1'b0}}};
          wire [PROD_W-1:0] middle_term = {
            {(PROD_W - SLICE_PROD_W - SLICE) {middle_s3[SLICE_PROD_W-1]}}, middle_s3, {SLICE{1'b0}}
          };
          wire [PROD_W-1:0] low_term = {{(PROD_W - SLICE_PROD_W) {low_s3[SLICE_PROD_W-1]}}, low_s3};

          always @(posedge clk) begin
            product_s4[tap*PROD_W+:PROD_W] <= high_term + middle_term + low_term;
          end
        end else begin : g_unused
          always @(posedge clk) begin
            product_s4[tap*PROD_W+:PROD_W] <= {PROD_W{1'b0}};
          end
        end
      end

      mfb_fir_tree #(
          .COUNT(MFB_TAPS),
          .IN_W (PROD_W),
          .OUT_W(SUM_W)
      ) u_tree (
          .clk     (clk),
          .tree_in (product_s4),
          .tree_sum(sum_all[tmpl*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // Scale to Q8 and saturate
  reg [MFB_Y_W-1:0] y_next;
  reg signed [SCALED_W-1:0] scaled;

  always @* begin
    y_next = {MFB_Y_W{1'b0}};
    for (index = 0; index < MFB_TEMPLATES; index = index + 1) begin
      scaled = sum_all[index*SUM_W+MFB_COEF_FRAC+:SCALED_W];
      if (scaled > SNR_MAX) begin
        y_next[index*MFB_SNR_W+:MFB_SNR_W] = SNR_MAX[MFB_SNR_W-1:0];
      end else if (scaled < SNR_MIN) begin
        y_next[index*MFB_SNR_W+:MFB_SNR_W] = SNR_MIN[MFB_SNR_W-1:0];
      end else begin
        y_next[index*MFB_SNR_W+:MFB_SNR_W] = scaled[MFB_SNR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    fir_slot_y  <= y_next;
    fir_slot_gd <= gd_bank[cbank_out*MFB_GDV_W+:MFB_GDV_W];
  end

  // Slots out
  assign fir_slot_valid = side_out[SIDE_VALID];
  assign fir_slot_first = side_out[SIDE_FIRST];
  assign fir_slot_last  = side_out[SIDE_LAST];
  assign fir_slot_bank  = side_out[SIDE_BANK];
  assign fir_slot_short = side_out[SIDE_SHORT];
  assign fir_slot_level = side_out[MFB_POS_W+:MFB_LEVEL_W];
  assign fir_slot_pos   = side_out[MFB_POS_W-1:0];
  assign fir_slot_desc  = fir_desc_q;
  assign fir_slot_sat   = rail_pipe[LATENCY-2];

endmodule
