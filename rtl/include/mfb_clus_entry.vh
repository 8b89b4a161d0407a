// Cluster table entry and carry word layout

// Best member, ordered by the top-K sort key
localparam MFB_BEST_SNR_LSB = 0;
localparam MFB_BEST_TOA_LSB = MFB_BEST_SNR_LSB + MFB_SNR_W;
localparam MFB_BEST_TRIAL_LSB = MFB_BEST_TOA_LSB + MFB_TOA_W;
localparam MFB_BEST_LEVEL_LSB = MFB_BEST_TRIAL_LSB + MFB_TRIAL_W;
localparam MFB_BEST_TMPL_LSB = MFB_BEST_LEVEL_LSB + MFB_LEVEL_W;
localparam MFB_BEST_TAUS_LSB = MFB_BEST_TMPL_LSB + MFB_TMPL_W;
localparam MFB_BEST_TAU8_LSB = MFB_BEST_TAUS_LSB + MFB_TAUS_W;
localparam MFB_BEST_GAP_BIT = MFB_BEST_TAU8_LSB + MFB_TAU8_W;
localparam MFB_BEST_SAT_BIT = MFB_BEST_GAP_BIT + 1;
localparam MFB_BEST_W = MFB_BEST_SAT_BIT + 1;
localparam MFB_BEST_KEY_W = MFB_SNR_W + MFB_TOA_W + MFB_TRIAL_W + MFB_LEVEL_W + MFB_TMPL_W;

// Integer member time, toa[35:4]
localparam MFB_CLUS_TIME_W = 32;
localparam MFB_CLUS_COUNT_W = 16;

// Member times relative to the index of their block set, from the earliest stamp the time unit can
// make (offset -1, fraction -8, the largest group delay, deepest level) to the last raw sample
localparam MFB_REL_EARLIEST_SIXTEENTHS = ((16 + (1 << MFB_GD_W) - 1) << (MFB_LEVELS - 1)) + 8;
localparam MFB_REL_EARLIEST = (MFB_REL_EARLIEST_SIXTEENTHS + 15) / 16;
localparam MFB_REL_LATEST = MFB_BLOCK - 1;
localparam MFB_REL_W = $clog2(
    (MFB_REL_EARLIEST + 1 > MFB_REL_LATEST + 2) ? MFB_REL_EARLIEST + 1 : MFB_REL_LATEST + 2
) + 1;

// Link bounds (time less or plus the link length) are kept clamped to one step outside that range
localparam MFB_REACH_WIDE_W = ((MFB_REL_W > MFB_LINK_W + 1) ? MFB_REL_W : MFB_LINK_W + 1) + 2;
localparam MFB_REACH_SPAN = MFB_REL_EARLIEST + MFB_REL_LATEST + 2;

// Carry word: best member, count, ranges, the highest recorded trial, the tau holder and the
// saturation flag of all members
localparam MFB_ENTRY_BEST_LSB = 0;
localparam MFB_ENTRY_COUNT_LSB = MFB_ENTRY_BEST_LSB + MFB_BEST_W;
localparam MFB_ENTRY_TRIAL_LO_LSB = MFB_ENTRY_COUNT_LSB + MFB_CLUS_COUNT_W;
localparam MFB_ENTRY_TRIAL_HI_LSB = MFB_ENTRY_TRIAL_LO_LSB + MFB_TRIAL_W;
localparam MFB_ENTRY_LEVEL_LO_LSB = MFB_ENTRY_TRIAL_HI_LSB + MFB_TRIAL_W;
localparam MFB_ENTRY_LEVEL_HI_LSB = MFB_ENTRY_LEVEL_LO_LSB + MFB_LEVEL_W;
localparam MFB_ENTRY_TIME_LO_LSB = MFB_ENTRY_LEVEL_HI_LSB + MFB_LEVEL_W;
localparam MFB_ENTRY_TIME_HI_LSB = MFB_ENTRY_TIME_LO_LSB + MFB_CLUS_TIME_W;
localparam MFB_ENTRY_RECORD_HI_LSB = MFB_ENTRY_TIME_HI_LSB + MFB_CLUS_TIME_W;
localparam MFB_ENTRY_HOLD_LSB = MFB_ENTRY_RECORD_HI_LSB + MFB_TRIAL_W;

// Tau holder: tau class, S/N, level, tau state and tau8 of one member
localparam MFB_HOLD_CLASS_LSB = 0;
localparam MFB_HOLD_SNR_LSB = MFB_HOLD_CLASS_LSB + 2;
localparam MFB_HOLD_LEVEL_LSB = MFB_HOLD_SNR_LSB + MFB_SNR_W;
localparam MFB_HOLD_TAUS_LSB = MFB_HOLD_LEVEL_LSB + MFB_LEVEL_W;
localparam MFB_HOLD_TAU8_LSB = MFB_HOLD_TAUS_LSB + MFB_TAUS_W;
localparam MFB_HOLD_W = MFB_HOLD_TAU8_LSB + MFB_TAU8_W;
localparam MFB_ENTRY_SAT_BIT = MFB_ENTRY_HOLD_LSB + MFB_HOLD_W;
localparam MFB_CARRY_W = MFB_ENTRY_SAT_BIT + 1;

// Table only: last trial and member flags
localparam MFB_ENTRY_LAST_LSB = MFB_CARRY_W;
localparam MFB_ENTRY_CARRIED_BIT = MFB_ENTRY_LAST_LSB + MFB_TRIAL_W;
localparam MFB_ENTRY_RECORDED_BIT = MFB_ENTRY_CARRIED_BIT + 1;
localparam MFB_ENTRY_INCOMPLETE_BIT = MFB_ENTRY_RECORDED_BIT + 1;

// Extent window: slots for the trial below the current one, the current one and the one above.
// Window slots hold link bounds and the near extent holds relative times, both MFB_REL_W wide.
localparam MFB_WINDOW_SLOTS = 3;
localparam MFB_EXTENT_VALID_BIT = 0;
localparam MFB_EXTENT_LO_LSB = 1;
localparam MFB_EXTENT_HI_LSB = MFB_EXTENT_LO_LSB + MFB_REL_W;
localparam MFB_EXTENT_W = MFB_EXTENT_HI_LSB + MFB_REL_W;
localparam MFB_ENTRY_WINDOW_LSB = MFB_ENTRY_INCOMPLETE_BIT + 1;

// Member record: one log word per entry and trial, up to one word per trial of a beam
localparam MFB_RECORD = (MFB_TRIALS > 256) ? MFB_TRIALS : 256;
localparam MFB_RECORD_W = $clog2(MFB_RECORD);
localparam MFB_RECORD_COUNT_W = MFB_RECORD_W + 1;

// Table only: the log word of the current trial and the extent of its members
localparam MFB_ENTRY_NEAR_LSB = MFB_ENTRY_WINDOW_LSB + MFB_WINDOW_SLOTS * MFB_EXTENT_W;
localparam MFB_ENTRY_WORD_VALID_BIT = MFB_ENTRY_NEAR_LSB + MFB_EXTENT_W;
localparam MFB_ENTRY_WORD_ADDR_LSB = MFB_ENTRY_WORD_VALID_BIT + 1;
localparam MFB_ENTRY_W = MFB_ENTRY_WORD_ADDR_LSB + MFB_RECORD_W;

// Table and carry store geometry, both 64 entries
localparam MFB_OPEN_W = 6;
localparam MFB_CARRY_COUNT_W = MFB_OPEN_W + 1;

// Log and trace words: trial and relative extent, and the carry slot once carried
localparam MFB_LOG_TRIAL_LSB = 0;
localparam MFB_LOG_LO_LSB = MFB_LOG_TRIAL_LSB + MFB_TRIAL_W;
localparam MFB_LOG_HI_LSB = MFB_LOG_LO_LSB + MFB_REL_W;
localparam MFB_LOG_W = MFB_LOG_HI_LSB + MFB_REL_W;
localparam MFB_TRACE_SLOT_LSB = MFB_LOG_W;
localparam MFB_TRACE_W = MFB_TRACE_SLOT_LSB + MFB_OPEN_W;

// Link bound clamped to one step outside the relative times of a set, which keeps every link test
// and every union of bounds as it is
localparam signed [MFB_REACH_WIDE_W-1:0] MFB_REACH_MIN = -(MFB_REL_EARLIEST + 1);
localparam signed [MFB_REACH_WIDE_W-1:0] MFB_REACH_MAX = MFB_REL_LATEST + 1;

function [MFB_REL_W-1:0] reach_clamp;
  input signed [MFB_REACH_WIDE_W-1:0] value;
  begin
    if (value < MFB_REACH_MIN) begin
      reach_clamp = MFB_REACH_MIN[MFB_REL_W-1:0];
    end else if (value > MFB_REACH_MAX) begin
      reach_clamp = MFB_REACH_MAX[MFB_REL_W-1:0];
    end else begin
      reach_clamp = value[MFB_REL_W-1:0];
    end
  end
endfunction
