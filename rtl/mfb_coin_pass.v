// Compare pipeline of the coincidence pass. One stored key a clock is compared with every record
// of the arriving list: set-index window, integer time and widened trial ranges, each split so
// that a stage holds one 32-bit add or compare. The key's expiry is decided against the latest
// set indices, and the key goes back to the store with the arriving beam in its mask.
module mfb_coin_pass (
    clk,
    rst_n,
    regs_coin_time,
    regs_coin_trial,
    pass_key_valid,
    pass_key,
    pass_key_addr,
    pass_beam,
    pass_index,
    pass_rec_time,
    pass_rec_lo,
    pass_rec_hi,
    pass_rec_valid,
    pass_latest,
    pass_latest_valid,
    pass_active,
    pass_hit_valid,
    pass_hit,
    pass_hit_beam,
    pass_expired,
    pass_wb_valid,
    pass_wb_addr,
    pass_wb_key,
    pass_busy
);

  `include "mfb_defs.vh"
  `include "mfb_coin_key.vh"

  localparam K = MFB_TOPK;
  localparam TIME_W = MFB_COIN_KEY_TIME_W;
  localparam HALF_W = MFB_INDEX_W / 2;
  localparam WIDE_W = MFB_TRIAL_W + 2;
  localparam [HALF_W-1:0] WINDOW = MFB_BLOCK;

  input wire clk;
  input wire rst_n;
  input wire [MFB_COIN_TIME_W-1:0] regs_coin_time;
  input wire [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;

  // Key read from the store
  input wire pass_key_valid;
  input wire [MFB_KEY_W-1:0] pass_key;
  input wire [MFB_KEY_PTR_W-1:0] pass_key_addr;

  // Arriving list, held for the whole pass
  input wire [MFB_BEAM_W-1:0] pass_beam;
  input wire [MFB_INDEX_W-1:0] pass_index;
  input wire [K*TIME_W-1:0] pass_rec_time;
  input wire [K*MFB_TRIAL_W-1:0] pass_rec_lo;
  input wire [K*MFB_TRIAL_W-1:0] pass_rec_hi;
  input wire [K-1:0] pass_rec_valid;

  // Latest set index of every beam, fixed during a pass
  input wire [MFB_BEAMS*MFB_INDEX_W-1:0] pass_latest;
  input wire [MFB_BEAMS-1:0] pass_latest_valid;
  input wire [MFB_BEAMS-1:0] pass_active;

  // Result of one key
  output reg pass_hit_valid;
  output reg [K-1:0] pass_hit;
  output reg [MFB_BEAM_W-1:0] pass_hit_beam;
  output reg pass_expired;
  output reg pass_wb_valid;
  output reg [MFB_KEY_PTR_W-1:0] pass_wb_addr;
  output reg [MFB_KEY_W-1:0] pass_wb_key;
  output wire pass_busy;

  integer rec;
  integer beam;

  // Limits from the registers, registered because they only change while idle
  reg signed [TIME_W-1:0] time_high;
  reg signed [TIME_W-1:0] time_low;
  reg [WIDE_W-1:0] trial_span;
  reg [K*WIDE_W-1:0] rec_hi_wide;
  reg [HALF_W:0] index_hi_up;
  reg [HALF_W:0] index_hi_down;

  always @(posedge clk) begin
    time_high <= {{(TIME_W - MFB_COIN_TIME_W) {1'b0}}, regs_coin_time};
    time_low <= -{{(TIME_W - MFB_COIN_TIME_W) {1'b0}}, regs_coin_time};
    trial_span <= {1'b0, regs_coin_trial, 1'b0};
    index_hi_up <= {1'b0, pass_index[MFB_INDEX_W-1:HALF_W]} + 1'b1;
    index_hi_down <= {1'b0, pass_index[MFB_INDEX_W-1:HALF_W]} - 1'b1;
    for (rec = 0; rec < K; rec = rec + 1) begin
      rec_hi_wide[rec*WIDE_W+:WIDE_W] <= {2'b00, pass_rec_hi[rec*MFB_TRIAL_W+:MFB_TRIAL_W]} +
          trial_span;
    end
  end

  // Stage valids
  reg valid_s1;
  reg valid_s2;
  reg valid_s3;
  reg valid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= pass_key_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  assign pass_busy = valid_s1 || valid_s2 || valid_s3 || valid_s4;

  // ------------------------------------------------------------------
  // Stage 1: key off the store
  // ------------------------------------------------------------------

  reg [MFB_KEY_W-1:0] key_s1;
  reg [MFB_KEY_PTR_W-1:0] addr_s1;

  always @(posedge clk) begin
    key_s1  <= pass_key;
    addr_s1 <= pass_key_addr;
  end

  wire [HALF_W-1:0] key_index_lo_s1 = key_s1[MFB_KEY_INDEX_LSB+:HALF_W];
  wire [HALF_W-1:0] key_index_hi_s1 = key_s1[MFB_KEY_INDEX_LSB+HALF_W+:HALF_W];
  wire [TIME_W-1:0] key_time_s1 = key_s1[MFB_KEY_TIME_LSB+:TIME_W];
  wire [MFB_TRIAL_W-1:0] key_hi_s1 = key_s1[MFB_KEY_HI_LSB+:MFB_TRIAL_W];

  // ------------------------------------------------------------------
  // Stage 2: low halves of the index differences and of the expiry bound, time differences.
  // The high halves of the differences are only tested for 0 and 1 apart, so they need no add.
  // ------------------------------------------------------------------

  reg [MFB_KEY_W-1:0] key_s2;
  reg [MFB_KEY_PTR_W-1:0] addr_s2;
  reg [HALF_W:0] ahead_lo_s2;
  reg [HALF_W:0] behind_lo_s2;
  reg [HALF_W:0] bound_lo_s2;
  reg hi_same_s2;
  reg hi_above_s2;
  reg hi_below_s2;
  reg [K*TIME_W-1:0] time_diff_s2;
  reg [WIDE_W-1:0] key_hi_wide_s2;

  always @(posedge clk) begin
    key_s2 <= key_s1;
    addr_s2 <= addr_s1;
    ahead_lo_s2 <= {1'b0, key_index_lo_s1} - {1'b0, pass_index[HALF_W-1:0]};
    behind_lo_s2 <= {1'b0, pass_index[HALF_W-1:0]} - {1'b0, key_index_lo_s1};
    bound_lo_s2 <= {1'b0, key_index_lo_s1} + {1'b0, WINDOW};
    hi_same_s2 <= key_index_hi_s1 == pass_index[MFB_INDEX_W-1:HALF_W];
    hi_above_s2 <= {1'b0, key_index_hi_s1} == index_hi_up;
    hi_below_s2 <= {1'b0, key_index_hi_s1} == index_hi_down;
    for (rec = 0; rec < K; rec = rec + 1) begin
      time_diff_s2[rec*TIME_W+:TIME_W] <= pass_rec_time[rec*TIME_W+:TIME_W] - key_time_s1;
    end
    key_hi_wide_s2 <= {2'b00, key_hi_s1} + trial_span;
  end

  wire [HALF_W-1:0] key_index_hi_s2 = key_s2[MFB_KEY_INDEX_LSB+HALF_W+:HALF_W];
  wire [MFB_TRIAL_W-1:0] key_lo_s2 = key_s2[MFB_KEY_LO_LSB+:MFB_TRIAL_W];

  // ------------------------------------------------------------------
  // Stage 3: high halves, time and trial tests, low halves of the expiry compares
  // ------------------------------------------------------------------

  reg [MFB_KEY_W-1:0] key_s3;
  reg [MFB_KEY_PTR_W-1:0] addr_s3;
  reg [HALF_W-1:0] ahead_lo_s3;
  reg [HALF_W-1:0] behind_lo_s3;
  reg ahead_near_s3;
  reg behind_near_s3;
  reg [HALF_W-1:0] bound_hi_s3;
  reg [MFB_BEAMS-1:0] later_lo_s3;
  reg [K-1:0] near_s3;

  reg signed [TIME_W-1:0] diff;
  reg [WIDE_W-1:0] rec_lo_wide;
  reg [K-1:0] near_s2;

  // Time and trial tests of every record
  always @(*) begin
    for (rec = 0; rec < K; rec = rec + 1) begin
      diff = time_diff_s2[rec*TIME_W+:TIME_W];
      rec_lo_wide = {2'b00, pass_rec_lo[rec*MFB_TRIAL_W+:MFB_TRIAL_W]};
      near_s2[rec] = (diff <= time_high) && (diff >= time_low) &&
          (rec_lo_wide <= key_hi_wide_s2) &&
          ({2'b00, key_lo_s2} <= rec_hi_wide[rec*WIDE_W+:WIDE_W]);
    end
  end

  always @(posedge clk) begin
    key_s3 <= key_s2;
    addr_s3 <= addr_s2;
    ahead_lo_s3 <= ahead_lo_s2[HALF_W-1:0];
    behind_lo_s3 <= behind_lo_s2[HALF_W-1:0];
    ahead_near_s3 <= ahead_lo_s2[HALF_W] ? hi_above_s2 : hi_same_s2;
    behind_near_s3 <= behind_lo_s2[HALF_W] ? hi_below_s2 : hi_same_s2;
    // The bound wraps at 64 bits, as the specification's unsigned sum does
    bound_hi_s3 <= key_index_hi_s2 + {{(HALF_W - 1) {1'b0}}, bound_lo_s2[HALF_W]};
    for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
      later_lo_s3[beam] <= pass_latest[beam*MFB_INDEX_W+:HALF_W] > bound_lo_s2[HALF_W-1:0];
    end
    near_s3 <= near_s2;
  end

  // ------------------------------------------------------------------
  // Stage 4: window test and high halves of the expiry compares
  // ------------------------------------------------------------------

  reg [MFB_KEY_W-1:0] key_s4;
  reg [MFB_KEY_PTR_W-1:0] addr_s4;
  reg window_s4;
  reg [MFB_BEAMS-1:0] later_lo_s4;
  reg [MFB_BEAMS-1:0] later_hi_s4;
  reg [MFB_BEAMS-1:0] equal_hi_s4;
  reg [K-1:0] near_s4;

  always @(posedge clk) begin
    key_s4 <= key_s3;
    addr_s4 <= addr_s3;
    window_s4 <= (ahead_near_s3 && (ahead_lo_s3 <= WINDOW)) ||
        (behind_near_s3 && (behind_lo_s3 <= WINDOW));
    later_lo_s4 <= later_lo_s3;
    for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
      later_hi_s4[beam] <= pass_latest[beam*MFB_INDEX_W+HALF_W+:HALF_W] > bound_hi_s3;
      equal_hi_s4[beam] <= pass_latest[beam*MFB_INDEX_W+HALF_W+:HALF_W] == bound_hi_s3;
    end
    near_s4 <= near_s3;
  end

  // ------------------------------------------------------------------
  // Stage 5: expiry, matches and the key's new mask
  // ------------------------------------------------------------------

  wire [MFB_BEAM_W-1:0] key_beam_s4 = key_s4[MFB_KEY_BEAM_LSB+:MFB_BEAM_W];
  wire [MFB_COIN_MASK_W-1:0] key_mask_s4 = key_s4[MFB_KEY_MASK_LSB+:MFB_COIN_MASK_W];

  // A key expires when every other active beam is past its window, and stays expired
  wire was_expired_s4 = key_s4[MFB_KEY_EXPIRED_BIT];
  reg expired_s4;

  always @(*) begin
    expired_s4 = 1'b1;
    for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
      if (pass_active[beam] && (beam[MFB_BEAM_W-1:0] != key_beam_s4) &&
          !(pass_latest_valid[beam] && (later_hi_s4[beam] || (equal_hi_s4[beam] && later_lo_s4[beam]))))
      begin
        expired_s4 = 1'b0;
      end
    end
  end

  wire takes_part_s4 = !expired_s4 && !was_expired_s4 && window_s4 && (key_beam_s4 != pass_beam);
  wire [K-1:0] hit_s4 = takes_part_s4 ? (near_s4 & pass_rec_valid) : {K{1'b0}};
  wire [MFB_COIN_MASK_W-1:0] new_bit = {{(MFB_COIN_MASK_W - 1) {1'b0}}, 1'b1} << pass_beam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_hit_valid <= 1'b0;
      pass_wb_valid  <= 1'b0;
    end else begin
      pass_hit_valid <= valid_s4;
      pass_wb_valid  <= valid_s4 && ((hit_s4 != {K{1'b0}}) || (expired_s4 && !was_expired_s4));
    end
  end

  always @(posedge clk) begin
    pass_hit <= hit_s4;
    pass_hit_beam <= key_beam_s4;
    pass_expired <= expired_s4 || was_expired_s4;
    pass_wb_addr <= addr_s4;
    pass_wb_key <= key_s4;
    pass_wb_key[MFB_KEY_MASK_LSB+:MFB_COIN_MASK_W] <= key_mask_s4 |
        ((hit_s4 != {K{1'b0}}) ? new_bit : {MFB_COIN_MASK_W{1'b0}});
    pass_wb_key[MFB_KEY_EXPIRED_BIT] <= expired_s4 || was_expired_s4;
  end

endmodule
