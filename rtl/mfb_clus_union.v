// Union of two cluster entries whose frontiers are aligned to the same trial
module mfb_clus_union (
    union_a_valid,
    union_a_entry,
    union_b_valid,
    union_b_entry,
    union_y_valid,
    union_y_entry
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  input wire union_a_valid;
  input wire [MFB_ENTRY_W-1:0] union_a_entry;
  input wire union_b_valid;
  input wire [MFB_ENTRY_W-1:0] union_b_entry;
  output wire union_y_valid;
  output reg [MFB_ENTRY_W-1:0] union_y_entry;

  localparam TW = MFB_CLUS_TIME_W;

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

  // field views
  wire [MFB_BEST_W-1:0] a_best = union_a_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W];
  wire [MFB_BEST_W-1:0] b_best = union_b_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W];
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
  wire a_carried = union_a_entry[MFB_ENTRY_CARRIED_BIT];
  wire b_carried = union_b_entry[MFB_ENTRY_CARRIED_BIT];
  wire [MFB_TRIAL_W-1:0] a_box_trial_lo = union_a_entry[MFB_ENTRY_BOX_TRIAL_LO_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] b_box_trial_lo = union_b_entry[MFB_ENTRY_BOX_TRIAL_LO_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] a_box_trial_hi = union_a_entry[MFB_ENTRY_BOX_TRIAL_HI_LSB+:MFB_TRIAL_W];
  wire [MFB_TRIAL_W-1:0] b_box_trial_hi = union_b_entry[MFB_ENTRY_BOX_TRIAL_HI_LSB+:MFB_TRIAL_W];
  wire [TW-1:0] a_box_time_lo = union_a_entry[MFB_ENTRY_BOX_TIME_LO_LSB+:TW];
  wire [TW-1:0] b_box_time_lo = union_b_entry[MFB_ENTRY_BOX_TIME_LO_LSB+:TW];
  wire [TW-1:0] a_box_time_hi = union_a_entry[MFB_ENTRY_BOX_TIME_HI_LSB+:TW];
  wire [TW-1:0] b_box_time_hi = union_b_entry[MFB_ENTRY_BOX_TIME_HI_LSB+:TW];
  wire a_now_valid = union_a_entry[MFB_ENTRY_NOW_VALID_BIT];
  wire b_now_valid = union_b_entry[MFB_ENTRY_NOW_VALID_BIT];
  wire [TW-1:0] a_now_lo = union_a_entry[MFB_ENTRY_NOW_LO_LSB+:TW];
  wire [TW-1:0] b_now_lo = union_b_entry[MFB_ENTRY_NOW_LO_LSB+:TW];
  wire [TW-1:0] a_now_hi = union_a_entry[MFB_ENTRY_NOW_HI_LSB+:TW];
  wire [TW-1:0] b_now_hi = union_b_entry[MFB_ENTRY_NOW_HI_LSB+:TW];
  wire a_prev_valid = union_a_entry[MFB_ENTRY_PREV_VALID_BIT];
  wire b_prev_valid = union_b_entry[MFB_ENTRY_PREV_VALID_BIT];
  wire [TW-1:0] a_prev_lo = union_a_entry[MFB_ENTRY_PREV_LO_LSB+:TW];
  wire [TW-1:0] b_prev_lo = union_b_entry[MFB_ENTRY_PREV_LO_LSB+:TW];
  wire [TW-1:0] a_prev_hi = union_a_entry[MFB_ENTRY_PREV_HI_LSB+:TW];
  wire [TW-1:0] b_prev_hi = union_b_entry[MFB_ENTRY_PREV_HI_LSB+:TW];

  // combined fields
  wire both_valid = union_a_valid & union_b_valid;
  wire both_carried = a_carried & b_carried;
  wire [MFB_CLUS_COUNT_W:0] count_sum = {1'b0, a_count} + {1'b0, b_count};

  assign union_y_valid = union_a_valid | union_b_valid;

  always @(*) begin
    if (!both_valid) begin
      union_y_entry = union_a_valid ? union_a_entry : union_b_entry;
    end else begin
      union_y_entry = union_a_entry;

      // members
      union_y_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W] = (best_key(a_best) >= best_key(b_best)) ?
          a_best : b_best;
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

      // box
      union_y_entry[MFB_ENTRY_CARRIED_BIT] = a_carried | b_carried;
      if (both_carried) begin
        union_y_entry[MFB_ENTRY_BOX_TRIAL_LO_LSB+:MFB_TRIAL_W] =
            (a_box_trial_lo <= b_box_trial_lo) ? a_box_trial_lo : b_box_trial_lo;
        union_y_entry[MFB_ENTRY_BOX_TRIAL_HI_LSB+:MFB_TRIAL_W] =
            (a_box_trial_hi >= b_box_trial_hi) ? a_box_trial_hi : b_box_trial_hi;
        union_y_entry[MFB_ENTRY_BOX_TIME_LO_LSB+:TW] = earlier(b_box_time_lo, a_box_time_lo) ?
            b_box_time_lo : a_box_time_lo;
        union_y_entry[MFB_ENTRY_BOX_TIME_HI_LSB+:TW] = earlier(a_box_time_hi, b_box_time_hi) ?
            b_box_time_hi : a_box_time_hi;
      end else if (b_carried) begin
        union_y_entry[MFB_ENTRY_BOX_TRIAL_LO_LSB+:MFB_TRIAL_W] = b_box_trial_lo;
        union_y_entry[MFB_ENTRY_BOX_TRIAL_HI_LSB+:MFB_TRIAL_W] = b_box_trial_hi;
        union_y_entry[MFB_ENTRY_BOX_TIME_LO_LSB+:TW] = b_box_time_lo;
        union_y_entry[MFB_ENTRY_BOX_TIME_HI_LSB+:TW] = b_box_time_hi;
      end

      // frontier extents
      union_y_entry[MFB_ENTRY_NOW_VALID_BIT] = a_now_valid | b_now_valid;
      if (a_now_valid && b_now_valid) begin
        union_y_entry[MFB_ENTRY_NOW_LO_LSB+:TW] = earlier(b_now_lo, a_now_lo) ? b_now_lo : a_now_lo;
        union_y_entry[MFB_ENTRY_NOW_HI_LSB+:TW] = earlier(a_now_hi, b_now_hi) ? b_now_hi : a_now_hi;
      end else if (b_now_valid) begin
        union_y_entry[MFB_ENTRY_NOW_LO_LSB+:TW] = b_now_lo;
        union_y_entry[MFB_ENTRY_NOW_HI_LSB+:TW] = b_now_hi;
      end
      union_y_entry[MFB_ENTRY_PREV_VALID_BIT] = a_prev_valid | b_prev_valid;
      if (a_prev_valid && b_prev_valid) begin
        union_y_entry[MFB_ENTRY_PREV_LO_LSB+:TW] = earlier(b_prev_lo, a_prev_lo) ? b_prev_lo :
            a_prev_lo;
        union_y_entry[MFB_ENTRY_PREV_HI_LSB+:TW] = earlier(a_prev_hi, b_prev_hi) ? b_prev_hi :
            a_prev_hi;
      end else if (b_prev_valid) begin
        union_y_entry[MFB_ENTRY_PREV_LO_LSB+:TW] = b_prev_lo;
        union_y_entry[MFB_ENTRY_PREV_HI_LSB+:TW] = b_prev_hi;
      end
    end
  end

endmodule
