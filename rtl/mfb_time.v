// Time of arrival, continuity verdicts and event bundles
//
// When a record is loaded we compare its expected index with the new header and return the
// verdict two clocks later. Every slot from the peak detector then passes a four-stage
// pipeline that stamps its candidate, adding the offset to the low index bits and only stepping
// the upper bits by one, and leaves as one bundle (series start, candidate, series end) for the
// clustering FIFO. The expected index, continuity bit and reseed bit of each context bank are
// rewritten during the series and read back on record beat 1.
module mfb_time (
    clk,
    rst_n,
    ctx_chk_valid,
    ctx_chk_bank,
    ctx_chk_index,
    ctx_chk_present,
    ctx_chk_first,
    time_verdict_valid,
    time_verdict,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_wb_valid,
    ctx_wb_bank,
    ctx_wb_beat,
    time_wb_data,
    time_retire_valid,
    time_retire_bank,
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
    time_ev_valid,
    time_ev_data,
    time_slot_done,
    time_cnt_gap,
    time_cnt_block
);

  `include "mfb_defs.vh"

  localparam HALF_W = 32;
  localparam SCALED_W = 23;
  localparam INDEX_LOW_W = SCALED_W - 4;
  localparam UPPER_W = MFB_TOA_W - SCALED_W;
  localparam STEP_LOW_W = UPPER_W / 2;
  localparam [HALF_W:0] BLOCK_STEP = MFB_BLOCK;

  input wire clk;
  input wire rst_n;

  input wire ctx_chk_valid;
  input wire ctx_chk_bank;
  input wire [63:0] ctx_chk_index;
  input wire ctx_chk_present;
  input wire ctx_chk_first;
  output reg time_verdict_valid;
  output reg [1:0] time_verdict;

  input wire ctx_ld_valid;
  input wire ctx_ld_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  // Only beat 1 is ours, and only its low 66 bits are defined
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_CTX_DATA_W-1:0] ctx_ld_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctx_wb_valid;
  input wire ctx_wb_bank;
  input wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  output reg [MFB_CTX_DATA_W-1:0] time_wb_data;
  output reg time_retire_valid;
  output reg time_retire_bank;

  input wire peak_slot_valid;
  // Stamps use the candidate's own level and offset
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_LEVEL_W-1:0] peak_slot_level;
  input wire [MFB_POS_W-1:0] peak_slot_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire peak_slot_first;
  input wire peak_slot_last;
  input wire peak_slot_bank;
  input wire [MFB_DESC_W-1:0] peak_slot_desc;
  input wire peak_slot_short;
  input wire peak_cand_valid;
  input wire [MFB_LEVEL_W-1:0] peak_cand_level;
  input wire [MFB_OFFSET_W-1:0] peak_cand_offset;
  input wire [MFB_FRAC_W-1:0] peak_cand_frac;
  input wire [MFB_TMPL_W-1:0] peak_cand_tmpl;
  input wire [MFB_SNR_W-1:0] peak_cand_snr;
  input wire [MFB_GD_W-1:0] peak_cand_gd;
  input wire [MFB_TAUS_W-1:0] peak_cand_taus;
  input wire [MFB_TAU8_W-1:0] peak_cand_tau8;
  input wire peak_cand_sat;

  output reg time_ev_valid;
  output reg [MFB_EV_W-1:0] time_ev_data;
  output reg time_slot_done;
  output reg time_cnt_gap;
  output reg time_cnt_block;

  // Per-bank state: record beat 1 and the running series
  reg [MFB_INDEX_W-1:0] time_expect[0:1];
  reg [1:0] time_cont;
  reg [1:0] time_reseed;
  reg [MFB_DESC_W-1:0] time_desc[0:1];

  // Verdict pipeline
  reg chk_valid_s1;
  reg chk_seed_s1;
  reg chk_cont_s1;
  reg chk_lo_match_s1;
  reg chk_hi_match_s1;

  wire [MFB_INDEX_W-1:0] chk_expect = time_expect[ctx_chk_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_s1       <= 1'b0;
      time_verdict_valid <= 1'b0;
      time_verdict       <= MFB_VERDICT_CONT;
    end else begin
      chk_valid_s1       <= ctx_chk_valid;
      time_verdict_valid <= chk_valid_s1;
      if (chk_valid_s1) begin
        if (chk_seed_s1) begin
          time_verdict <= MFB_VERDICT_SEED;
        end else if (!chk_cont_s1 || !chk_lo_match_s1 || !chk_hi_match_s1) begin
          time_verdict <= MFB_VERDICT_GAP;
        end else begin
          time_verdict <= MFB_VERDICT_CONT;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ctx_chk_valid) begin
      chk_seed_s1     <= !ctx_chk_present || ctx_chk_first || time_reseed[ctx_chk_bank];
      chk_cont_s1     <= time_cont[ctx_chk_bank];
      chk_lo_match_s1 <= (chk_expect[HALF_W-1:0] == ctx_chk_index[HALF_W-1:0]);
      chk_hi_match_s1 <= (chk_expect[63:HALF_W] == ctx_chk_index[63:HALF_W]);
    end
  end

  // Slot pipeline valid bits
  reg slot_valid_s1;
  reg slot_valid_s2;
  reg slot_valid_s3;
  reg cand_valid_s1;
  reg cand_valid_s2;
  reg cand_valid_s3;
  reg [2:0] first_pipe;
  reg [2:0] last_pipe;
  reg [2:0] short_pipe;
  reg [2:0] bank_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s1 <= 1'b0;
      slot_valid_s2 <= 1'b0;
      slot_valid_s3 <= 1'b0;
      cand_valid_s1 <= 1'b0;
      cand_valid_s2 <= 1'b0;
      cand_valid_s3 <= 1'b0;
      first_pipe    <= 3'd0;
      last_pipe     <= 3'd0;
    end else begin
      slot_valid_s1 <= peak_slot_valid;
      slot_valid_s2 <= slot_valid_s1;
      slot_valid_s3 <= slot_valid_s2;
      cand_valid_s1 <= peak_slot_valid && peak_cand_valid;
      cand_valid_s2 <= cand_valid_s1;
      cand_valid_s3 <= cand_valid_s2;
      first_pipe    <= {first_pipe[1:0], peak_slot_valid && peak_slot_first};
      last_pipe     <= {last_pipe[1:0], peak_slot_valid && peak_slot_last};
    end
  end

  always @(posedge clk) begin
    short_pipe <= {short_pipe[1:0], peak_slot_short};
    bank_pipe  <= {bank_pipe[1:0], peak_slot_bank};
  end

  // Candidate fields ride along
  reg [MFB_LEVEL_W-1:0] level_pipe[0:2];
  reg [MFB_TMPL_W-1:0] tmpl_pipe[0:2];
  reg [MFB_SNR_W-1:0] snr_pipe[0:2];
  reg [MFB_TAUS_W-1:0] taus_pipe[0:2];
  reg [MFB_TAU8_W-1:0] tau8_pipe[0:2];
  reg [2:0] sat_pipe;

  integer stage;
  always @(posedge clk) begin
    level_pipe[0] <= peak_cand_level;
    tmpl_pipe[0]  <= peak_cand_tmpl;
    snr_pipe[0]   <= peak_cand_snr;
    taus_pipe[0]  <= peak_cand_taus;
    tau8_pipe[0]  <= peak_cand_tau8;
    sat_pipe      <= {sat_pipe[1:0], peak_cand_sat};
    for (stage = 1; stage < 3; stage = stage + 1) begin
      level_pipe[stage] <= level_pipe[stage-1];
      tmpl_pipe[stage]  <= tmpl_pipe[stage-1];
      snr_pipe[stage]   <= snr_pipe[stage-1];
      taus_pipe[stage]  <= taus_pipe[stage-1];
      tau8_pipe[stage]  <= tau8_pipe[stage-1];
    end
  end

  // Series descriptor of each bank
  always @(posedge clk) begin
    if (peak_slot_valid && peak_slot_first) begin
      time_desc[peak_slot_bank] <= peak_slot_desc;
    end
  end

  // Stage 1: offset in sixteenths scaled to raw samples, and the group delay
  wire [15:0] cand_sixteenths = {peak_cand_offset[MFB_OFFSET_W-1], peak_cand_offset, 4'd0} +
      {{(16 - MFB_FRAC_W) {peak_cand_frac[MFB_FRAC_W-1]}}, peak_cand_frac};
  wire [SCALED_W-1:0] cand_scaled = {{(SCALED_W - 16) {cand_sixteenths[15]}}, cand_sixteenths}
      << peak_cand_level;
  wire [SCALED_W-1:0] gd_scaled = {{(SCALED_W - MFB_GD_W) {1'b0}}, peak_cand_gd} << peak_cand_level;
  wire [SCALED_W-1:0] half_bin = {{(SCALED_W - 6) {1'b0}}, ((6'd1 << peak_cand_level) - 6'd1)} << 3;

  reg [SCALED_W-1:0] scaled_s1;
  reg [SCALED_W-1:0] delay_s1;
  reg [SCALED_W-1:0] shift_s2;
  reg [SCALED_W:0] toa_low_s3;

  wire [MFB_DESC_W-1:0] desc_s3 = time_desc[bank_pipe[2]];
  wire [HALF_W-1:0] index_high_s1 = time_desc[bank_pipe[0]][MFB_DESC_INDEX_LSB+HALF_W+:HALF_W];
  wire [INDEX_LOW_W-1:0] index_low_s2 = time_desc[bank_pipe[1]][MFB_DESC_INDEX_LSB+:INDEX_LOW_W];
  wire [UPPER_W-1:0] index_upper_s3 = desc_s3[MFB_DESC_INDEX_LSB+INDEX_LOW_W+:UPPER_W];
  wire shift_negative_s2 = shift_s2[SCALED_W-1];
  reg shift_negative_s3;

  // Stages 2 and 3: offset less group delay, then the lower part of the stamp
  always @(posedge clk) begin
    scaled_s1         <= cand_scaled;
    delay_s1          <= gd_scaled - half_bin;
    shift_s2          <= scaled_s1 - delay_s1;
    toa_low_s3        <= {1'b0, index_low_s2, 4'd0} + {1'b0, shift_s2};
    shift_negative_s3 <= shift_negative_s2;
  end

  // Above the shift's own bits the stamp is the index plus the shift's sign extension and the low
  // carry, so it is the index less one, the index or the index plus one. Each bank keeps its upper
  // index stepped both ways, the lower half a clock after its descriptor and the upper half a
  // clock later, in time for the first slot's stage 4, which only picks by the sign and the
  // carry, because a full add behind the carry missed the clock.
  reg [STEP_LOW_W:0] step_less_low[0:1];
  reg [STEP_LOW_W:0] step_more_low[0:1];
  reg [UPPER_W-1:0] time_upper_less[0:1];
  reg [UPPER_W-1:0] time_upper_more[0:1];

  wire [UPPER_W-1:0] bank0_upper = time_desc[0][MFB_DESC_INDEX_LSB+INDEX_LOW_W+:UPPER_W];
  wire [UPPER_W-1:0] bank1_upper = time_desc[1][MFB_DESC_INDEX_LSB+INDEX_LOW_W+:UPPER_W];

  always @(posedge clk) begin
    step_less_low[0] <= {1'b0, bank0_upper[STEP_LOW_W-1:0]} - 1'b1;
    step_more_low[0] <= {1'b0, bank0_upper[STEP_LOW_W-1:0]} + 1'b1;
    step_less_low[1] <= {1'b0, bank1_upper[STEP_LOW_W-1:0]} - 1'b1;
    step_more_low[1] <= {1'b0, bank1_upper[STEP_LOW_W-1:0]} + 1'b1;
    time_upper_less[0] <= {
      bank0_upper[UPPER_W-1:STEP_LOW_W] - step_less_low[0][STEP_LOW_W],
      step_less_low[0][STEP_LOW_W-1:0]
    };
    time_upper_more[0] <= {
      bank0_upper[UPPER_W-1:STEP_LOW_W] + step_more_low[0][STEP_LOW_W],
      step_more_low[0][STEP_LOW_W-1:0]
    };
    time_upper_less[1] <= {
      bank1_upper[UPPER_W-1:STEP_LOW_W] - step_less_low[1][STEP_LOW_W],
      step_less_low[1][STEP_LOW_W-1:0]
    };
    time_upper_more[1] <= {
      bank1_upper[UPPER_W-1:STEP_LOW_W] + step_more_low[1][STEP_LOW_W],
      step_more_low[1][STEP_LOW_W-1:0]
    };
  end

  // Stage 4: upper part and the bundle
  wire [UPPER_W-1:0] upper_less_s3 = time_upper_less[bank_pipe[2]];
  wire [UPPER_W-1:0] upper_more_s3 = time_upper_more[bank_pipe[2]];
  wire [UPPER_W-1:0] toa_high_plain = shift_negative_s3 ? upper_less_s3 : index_upper_s3;
  wire [UPPER_W-1:0] toa_high_carry = shift_negative_s3 ? index_upper_s3 : upper_more_s3;
  wire [UPPER_W-1:0] toa_high = toa_low_s3[SCALED_W] ? toa_high_carry : toa_high_plain;
  wire gap_s3 = (desc_s3[MFB_DESC_VERDICT_LSB+:2] == MFB_VERDICT_GAP);

  reg [MFB_EV_W-1:0] bundle;
  always @(*) begin
    bundle = {MFB_EV_W{1'b0}};
    bundle[MFB_EV_START_BIT] = first_pipe[2];
    bundle[MFB_EV_CAND_BIT] = cand_valid_s3;
    bundle[MFB_EV_END_BIT] = last_pipe[2];
    bundle[MFB_EV_SHORT_BIT] = last_pipe[2] && short_pipe[2];
    bundle[MFB_EV_DESC_LSB+:MFB_DESC_W] = desc_s3;
    bundle[MFB_EV_LEVEL_LSB+:MFB_LEVEL_W] = level_pipe[2];
    bundle[MFB_EV_TMPL_LSB+:MFB_TMPL_W] = tmpl_pipe[2];
    bundle[MFB_EV_SNR_LSB+:MFB_SNR_W] = snr_pipe[2];
    bundle[MFB_EV_TOA_LSB+:MFB_TOA_W] = {toa_high, toa_low_s3[SCALED_W-1:0]};
    bundle[MFB_EV_TAUS_LSB+:MFB_TAUS_W] = taus_pipe[2];
    bundle[MFB_EV_TAU8_LSB+:MFB_TAU8_W] = tau8_pipe[2];
    bundle[MFB_EV_GAP_BIT] = gap_s3;
    bundle[MFB_EV_SAT_BIT] = sat_pipe[2];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_ev_valid     <= 1'b0;
      time_ev_data      <= {MFB_EV_W{1'b0}};
      time_slot_done    <= 1'b0;
      time_retire_valid <= 1'b0;
      time_retire_bank  <= 1'b0;
      time_cnt_gap      <= 1'b0;
      time_cnt_block    <= 1'b0;
    end else begin
      time_ev_valid     <= slot_valid_s3 && (first_pipe[2] || cand_valid_s3 || last_pipe[2]);
      time_ev_data      <= bundle;
      time_slot_done    <= slot_valid_s3;
      time_retire_valid <= last_pipe[2];
      time_retire_bank  <= bank_pipe[2];
      time_cnt_gap      <= first_pipe[2] && gap_s3;
      time_cnt_block    <= last_pipe[2];
    end
  end

  // Expected index of the next block, split over two clocks
  reg  [  HALF_W:0] next_low_s1;
  wire [HALF_W-1:0] next_high = index_high_s1 + next_low_s1[HALF_W];

  always @(posedge clk) begin
    next_low_s1 <= {1'b0, peak_slot_desc[MFB_DESC_INDEX_LSB+:HALF_W]} + BLOCK_STEP;
  end

  // A short seed block leaves statistics it never measured, so its record asks for another seed
  wire last_seed = time_desc[bank_pipe[0]][MFB_DESC_VERDICT_LSB+:2] == MFB_VERDICT_SEED;

  // Bank state: loads from the record, updates from the running series
  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_cont   <= 2'b00;
      time_reseed <= 2'b00;
    end else begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        if (ctx_ld_valid && (ctx_ld_bank == bank[0]) && (ctx_ld_beat == MFB_CTX_TIME_BEAT)) begin
          time_cont[bank]   <= ctx_ld_data[64];
          time_reseed[bank] <= ctx_ld_data[65];
        end else if (last_pipe[0] && (bank_pipe[0] == bank[0])) begin
          time_cont[bank]   <= !short_pipe[0];
          time_reseed[bank] <= short_pipe[0] && last_seed;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < 2; bank = bank + 1) begin
      if (ctx_ld_valid && (ctx_ld_bank == bank[0]) && (ctx_ld_beat == MFB_CTX_TIME_BEAT)) begin
        time_expect[bank] <= ctx_ld_data[63:0];
      end else if (first_pipe[0] && (bank_pipe[0] == bank[0])) begin
        time_expect[bank] <= {next_high, next_low_s1[HALF_W-1:0]};
      end
    end
  end

  // Writeback read of beat 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_wb_data <= {MFB_CTX_DATA_W{1'b0}};
    end else if (ctx_wb_valid && (ctx_wb_beat == MFB_CTX_TIME_BEAT)) begin
      time_wb_data <= {
        {(MFB_CTX_DATA_W - 66) {1'b0}},
        time_reseed[ctx_wb_bank],
        time_cont[ctx_wb_bank],
        time_expect[ctx_wb_bank]
      };
    end else begin
      time_wb_data <= {MFB_CTX_DATA_W{1'b0}};
    end
  end

endmodule
