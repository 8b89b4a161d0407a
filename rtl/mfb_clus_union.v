// Union of two cluster entries whose extent windows refer to the same trials
module mfb_clus_union (
    union_a_valid,
    union_a_entry,
    union_b_valid,
    union_b_entry,
    union_y_valid,
    union_y_entry,
    union_y_drop
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  input wire union_a_valid;
  input wire [MFB_ENTRY_W-1:0] union_a_entry;
  input wire union_b_valid;
  input wire [MFB_ENTRY_W-1:0] union_b_entry;
  output wire union_y_valid;
  output reg [MFB_ENTRY_W-1:0] union_y_entry;
  output wire union_y_drop;

  localparam TW = MFB_CLUS_TIME_W;
  localparam EW = MFB_EXTENT_W;

  // Sort key, larger is better: higher S/N, then lower ToA, trial, level and template
  function [MFB_BEST_KEY_W-1:0] best_key;
    input [MFB_BEST_W-1:0] best;
    begin
      best_key = {
        ~best[MFB_BEST_SNR_LSB+MFB_SNR_W-1],
        best[MFB_BEST_SNR_LSB+:MFB_SNR_W-1],
        ~best[MFB_BEST_TOA_LSB+:MFB_TOA_W],
        ~best[MFB_BEST_TRIAL_LSB+:MFB_TRIAL_W],
        ~best[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W],
        ~best[MFB_BEST_TMPL_LSB+:MFB_TMPL_W]
      };
    end
  endfunction

  // Tau holder order, larger is better: higher class and S/N, then lower tau8, tau state and level
  function [MFB_HOLD_W-1:0] hold_key;
    input [MFB_HOLD_W-1:0] hold;
    begin
      hold_key = {
        hold[MFB_HOLD_CLASS_LSB+:2],
        ~hold[MFB_HOLD_SNR_LSB+MFB_SNR_W-1],
        hold[MFB_HOLD_SNR_LSB+:MFB_SNR_W-1],
        hold[MFB_HOLD_TAU8_LSB+MFB_TAU8_W-1],
        ~hold[MFB_HOLD_TAU8_LSB+:MFB_TAU8_W-1],
        ~hold[MFB_HOLD_TAUS_LSB+:MFB_TAUS_W],
        ~hold[MFB_HOLD_LEVEL_LSB+:MFB_LEVEL_W]
      };
    end
  endfunction

  // Times wrap, so order them by their signed difference
  function earlier;
    input [TW-1:0] first;
    input [TW-1:0] second;
    reg [TW-1:0] difference;
    begin
      difference = first - second;
      earlier = difference[TW-1];
    end
  endfunction

  // Extent bounds and near times are relative to the set's index and never wrap
  function [EW-1:0] extent_union;
    input [EW-1:0] first;
    input [EW-1:0] second;
    reg signed [MFB_REL_W-1:0] first_lo;
    reg signed [MFB_REL_W-1:0] first_hi;
    reg signed [MFB_REL_W-1:0] second_lo;
    reg signed [MFB_REL_W-1:0] second_hi;
    begin
      first_lo  = first[MFB_EXTENT_LO_LSB+:MFB_REL_W];
      first_hi  = first[MFB_EXTENT_HI_LSB+:MFB_REL_W];
      second_lo = second[MFB_EXTENT_LO_LSB+:MFB_REL_W];
      second_hi = second[MFB_EXTENT_HI_LSB+:MFB_REL_W];
      if (!second[MFB_EXTENT_VALID_BIT]) begin
        extent_union = first;
      end else if (!first[MFB_EXTENT_VALID_BIT]) begin
        extent_union = second;
      end else begin
        extent_union = first;
        extent_union[MFB_EXTENT_LO_LSB+:MFB_REL_W] = (second_lo < first_lo) ? second_lo : first_lo;
        extent_union[MFB_EXTENT_HI_LSB+:MFB_REL_W] = (second_hi > first_hi) ? second_hi : first_hi;
      end
    end
  endfunction

  // field views
  wire [MFB_BEST_W-1:0] a_best = union_a_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W];
  wire [MFB_BEST_W-1:0] b_best = union_b_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W];
  wire [MFB_HOLD_W-1:0] a_hold = union_a_entry[MFB_ENTRY_HOLD_LSB+:MFB_HOLD_W];
  wire [MFB_HOLD_W-1:0] b_hold = union_b_entry[MFB_ENTRY_HOLD_LSB+:MFB_HOLD_W];
  wire [MFB_CLUS_COUNT_W-1:0] a_count = union_a_entry[MFB_ENTRY_COUNT_LSB+:MFB_CLUS_COUNT_W];
  wire [MFB_CLUS_COUNT_W-1:0] b_count = union_b_entry[MFB_ENTRY_COUNT_LSB+:MFB_CLUS_COUNT_W];
  wire [MFB_TRIAL_W-1:0] a_trial_lo = union_a_entry[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] b_trial_lo = union_b_entry[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] a_trial_hi = union_a_entry[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] b_trial_hi = union_b_entry[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W];
  wire [MFB_LEVEL_W-1:0] a_level_lo = union_a_entry[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W];
  wire [MFB_LEVEL_W-1:0] b_level_lo = union_b_entry[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W];
  wire [MFB_LEVEL_W-1:0] a_level_hi = union_a_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W];
  wire [MFB_LEVEL_W-1:0] b_level_hi = union_b_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W];
  wire [TW-1:0] a_time_lo = union_a_entry[MFB_ENTRY_TIME_LO_LSB+:TW];
  wire [TW-1:0] b_time_lo = union_b_entry[MFB_ENTRY_TIME_LO_LSB+:TW];
  wire [TW-1:0] a_time_hi = union_a_entry[MFB_ENTRY_TIME_HI_LSB+:TW];
  wire [TW-1:0] b_time_hi = union_b_entry[MFB_ENTRY_TIME_HI_LSB+:TW];
  wire [MFB_TRIAL_W-1:0] a_record_hi = union_a_entry[MFB_ENTRY_RECORD_HI_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] b_record_hi = union_b_entry[MFB_ENTRY_RECORD_HI_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] a_last = union_a_entry[MFB_ENTRY_LAST_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] b_last = union_b_entry[MFB_ENTRY_LAST_LSB+:MFB_TRIAL_W];
  wire a_recorded = union_a_entry[MFB_ENTRY_RECORDED_BIT];
  wire b_recorded = union_b_entry[MFB_ENTRY_RECORDED_BIT];

  // combined fields
  wire both_valid = union_a_valid & union_b_valid;
  wire [MFB_CLUS_COUNT_W:0] count_sum = {1'b0, a_count} + {1'b0, b_count};

  // When both parts hold a log word of the current trial, the first part's word is kept
  wire a_word = union_a_entry[MFB_ENTRY_WORD_VALID_BIT];
  wire b_word = union_b_entry[MFB_ENTRY_WORD_VALID_BIT];

  assign union_y_valid = union_a_valid | union_b_valid;
  assign union_y_drop  = both_valid && a_word && b_word;

  integer slot;

  always @(*) begin
    if (!both_valid) begin
      union_y_entry = union_a_valid ? union_a_entry : union_b_entry;
    end else begin
      union_y_entry = union_a_entry;

      // members
      union_y_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W] = (best_key(a_best) >= best_key(b_best)) ?
          a_best : b_best;
      union_y_entry[MFB_ENTRY_HOLD_LSB+:MFB_HOLD_W] = (hold_key(a_hold) >= hold_key(b_hold)) ?
          a_hold : b_hold;
      union_y_entry[MFB_ENTRY_COUNT_LSB+:MFB_CLUS_COUNT_W] =
          count_sum[MFB_CLUS_COUNT_W] ? {MFB_CLUS_COUNT_W{1'b1}} : count_sum[MFB_CLUS_COUNT_W-1:0];
      union_y_entry[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W] =
          (a_trial_lo <= b_trial_lo) ? a_trial_lo : b_trial_lo;
      union_y_entry[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W] =
          (a_trial_hi >= b_trial_hi) ? a_trial_hi : b_trial_hi;
      union_y_entry[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W] =
          (a_level_lo <= b_level_lo) ? a_level_lo : b_level_lo;
      union_y_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W] =
          (a_level_hi >= b_level_hi) ? a_level_hi : b_level_hi;
      union_y_entry[MFB_ENTRY_TIME_LO_LSB+:TW] = earlier(b_time_lo, a_time_lo) ? b_time_lo :
          a_time_lo;
      union_y_entry[MFB_ENTRY_TIME_HI_LSB+:TW] = earlier(a_time_hi, b_time_hi) ? b_time_hi :
          a_time_hi;

      // recorded members and flags
      if (b_recorded && (!a_recorded || (b_record_hi > a_record_hi))) begin
        union_y_entry[MFB_ENTRY_RECORD_HI_LSB+:MFB_TRIAL_W] = b_record_hi;
      end
      union_y_entry[MFB_ENTRY_LAST_LSB+:MFB_TRIAL_W] = (a_last >= b_last) ? a_last : b_last;
      union_y_entry[MFB_ENTRY_CARRIED_BIT] = union_a_entry[MFB_ENTRY_CARRIED_BIT] |
          union_b_entry[MFB_ENTRY_CARRIED_BIT];
      union_y_entry[MFB_ENTRY_RECORDED_BIT] = a_recorded | b_recorded;
      union_y_entry[MFB_ENTRY_INCOMPLETE_BIT] = union_a_entry[MFB_ENTRY_INCOMPLETE_BIT] |
          union_b_entry[MFB_ENTRY_INCOMPLETE_BIT];
      union_y_entry[MFB_ENTRY_SAT_BIT] = union_a_entry[MFB_ENTRY_SAT_BIT] |
          union_b_entry[MFB_ENTRY_SAT_BIT];

      // members of the current trial in the log
      union_y_entry[MFB_ENTRY_NEAR_LSB+:EW] = extent_union(union_a_entry[MFB_ENTRY_NEAR_LSB+:EW],
                                                           union_b_entry[MFB_ENTRY_NEAR_LSB+:EW]);
      if (!a_word) begin
        union_y_entry[MFB_ENTRY_WORD_VALID_BIT] = b_word;
        union_y_entry[MFB_ENTRY_WORD_ADDR_LSB+:MFB_RECORD_W] =
            union_b_entry[MFB_ENTRY_WORD_ADDR_LSB+:MFB_RECORD_W];
      end

      // extents, slot by slot
      for (slot = 0; slot < MFB_WINDOW_SLOTS; slot = slot + 1) begin
        union_y_entry[MFB_ENTRY_WINDOW_LSB+slot*EW+:EW] = extent_union(
          union_a_entry[MFB_ENTRY_WINDOW_LSB+slot*EW+:EW],
          union_b_entry[MFB_ENTRY_WINDOW_LSB+slot*EW+:EW]
        );
      end
    end
  end

endmodule
