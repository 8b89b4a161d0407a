// Shared widths, field positions and codes, included inside every module body
`include "mfb_build.vh"

// Field widths, the same in both builds
localparam MFB_BEAM_W = 3;
localparam MFB_TRIAL_W = 10;
localparam MFB_SERIES_W = 13;
localparam MFB_LEVEL_W = 3;
localparam MFB_TMPL_W = 3;
localparam MFB_POS_W = 10;
localparam MFB_INDEX_W = 64;
localparam MFB_TOA_W = 68;
localparam MFB_TOA_FRAC = 4;
localparam MFB_RAW_W = 16;
localparam MFB_LSAMP_W = MFB_RAW_W + MFB_LEVELS - 1;
localparam MFB_NORM_W = 16;
localparam MFB_NORM_FRAC = 8;
localparam MFB_COEF_W = 12;
localparam MFB_COEF_FRAC = 11;
localparam MFB_SNR_W = 20;
localparam MFB_SNR_FRAC = 8;
localparam MFB_GD_W = 9;
localparam MFB_FRAC_W = 5;
localparam MFB_TAUS_W = 2;
localparam MFB_TAU8_W = 8;
localparam MFB_OFFSET_W = 11;
localparam MFB_VERTEX_W = 32;

// Normalizer arithmetic
localparam MFB_STRIDED = 32;
localparam MFB_STAT_W = 32;
localparam MFB_STAT_FRAC = 4;
localparam MFB_RECIP_W = 25;
localparam MFB_RECIP_SHIFT = 24;
localparam MFB_MAD_SCALE = 1518;
localparam MFB_MAD_SCALE_SHIFT = 10;
localparam MFB_CLIPK_W = 4;
localparam MFB_SHIFT_W = 4;
localparam MFB_FLOOR_W = 16;
localparam MFB_LINK_W = 16;

// Derived sizes
localparam MFB_SLOTS = 2 * MFB_BLOCK - (MFB_BLOCK >> (MFB_LEVELS - 1));
localparam MFB_HIST = MFB_TAPS - 1;
localparam MFB_Y_W = MFB_TEMPLATES * MFB_SNR_W;
localparam MFB_GDV_W = MFB_TEMPLATES * MFB_GD_W;

// Continuity verdict
localparam [1:0] MFB_VERDICT_CONT = 2'd0;
localparam [1:0] MFB_VERDICT_GAP = 2'd1;
localparam [1:0] MFB_VERDICT_SEED = 2'd2;

// Threshold bank, one packed vector per bank
localparam MFB_THR_DET_LSB = 0;
localparam MFB_THR_TRIG_LSB = 20;
localparam MFB_THR_LINK_LSB = 40;
localparam MFB_THR_CLIPK_LSB = 56;
localparam MFB_THR_SHIFT_LSB = 60;
localparam MFB_THR_FLOOR_LSB = 64;
localparam MFB_THR_W = 80;

// Series descriptor, valid with a slot's first flag
localparam MFB_DESC_BEAM_LSB = 0;
localparam MFB_DESC_TRIAL_LSB = 3;
localparam MFB_DESC_INDEX_LSB = 13;
localparam MFB_DESC_VERDICT_LSB = 77;
localparam MFB_DESC_CBANK_BIT = 79;
localparam MFB_DESC_BSET_START_BIT = 80;
localparam MFB_DESC_BSET_END_BIT = 81;
localparam MFB_DESC_BREAK_BIT = 82;
localparam MFB_DESC_W = 83;

// Event bundle from mfb_time to the candidate FIFO
localparam MFB_EV_START_BIT = 0;
localparam MFB_EV_CAND_BIT = 1;
localparam MFB_EV_END_BIT = 2;
localparam MFB_EV_SHORT_BIT = 3;
localparam MFB_EV_DESC_LSB = 4;
localparam MFB_EV_LEVEL_LSB = MFB_EV_DESC_LSB + MFB_DESC_W;
localparam MFB_EV_TMPL_LSB = MFB_EV_LEVEL_LSB + MFB_LEVEL_W;
localparam MFB_EV_SNR_LSB = MFB_EV_TMPL_LSB + MFB_TMPL_W;
localparam MFB_EV_TOA_LSB = MFB_EV_SNR_LSB + MFB_SNR_W;
localparam MFB_EV_TAUS_LSB = MFB_EV_TOA_LSB + MFB_TOA_W;
localparam MFB_EV_TAU8_LSB = MFB_EV_TAUS_LSB + MFB_TAUS_W;
localparam MFB_EV_GAP_BIT = MFB_EV_TAU8_LSB + MFB_TAU8_W;
localparam MFB_EV_SAT_BIT = MFB_EV_GAP_BIT + 1;
localparam MFB_EV_W = MFB_EV_SAT_BIT + 1;

// Ring records: 256 bits, word 0 in bits 63:0
localparam MFB_REC_W = 256;
localparam [7:0] MFB_REC_TYPE_HEADER = 8'h01;
localparam [7:0] MFB_REC_TYPE_CAND = 8'h02;
localparam MFB_REC_TYPE_LSB = 248;

// Candidate record fields
localparam MFB_CR_TOA_INT_LSB = 0;
localparam MFB_CR_TOA_FRAC_LSB = 64;
localparam MFB_CR_SNR_LSB = 68;
localparam MFB_CR_LEVEL_LSB = 88;
localparam MFB_CR_TMPL_LSB = 91;
localparam MFB_CR_TAUS_LSB = 94;
localparam MFB_CR_TAU8_LSB = 96;
localparam MFB_CR_TRIAL_LSB = 104;
localparam MFB_CR_BEAM_LSB = 114;
localparam MFB_CR_GAP_BIT = 120;
localparam MFB_CR_CARRIED_BIT = 121;
localparam MFB_CR_FORCED_BIT = 122;
localparam MFB_CR_TAU_LEVEL_LSB = 123;
localparam MFB_CR_SAT_BIT = 126;
localparam MFB_CR_MEMBERS_LSB = 128;
localparam MFB_CR_TRIAL_LO_LSB = 144;
localparam MFB_CR_TRIAL_HI_LSB = 154;
localparam MFB_CR_LEVEL_LO_LSB = 164;
localparam MFB_CR_LEVEL_HI_LSB = 167;
localparam MFB_CR_SPAN_LSB = 192;
localparam MFB_CR_COIN_MASK_LSB = 224;
localparam MFB_CR_COIN_FLAG_BIT = 232;

// List header record fields
localparam MFB_LH_INDEX_LSB = 0;
localparam MFB_LH_COUNT_LSB = 64;
localparam MFB_LH_BEAM_LSB = 72;
localparam MFB_LH_CLOSED_LSB = 80;
localparam MFB_LH_DISCARD_LSB = 96;
localparam MFB_LH_EARLY_LSB = 112;
localparam MFB_LH_GAP_BIT = 128;
localparam MFB_LH_BREAK_BIT = 129;
localparam MFB_LH_FLUSH_BIT = 130;
localparam MFB_LH_CBANK_BIT = 131;
localparam MFB_LH_PARTIAL_BIT = 132;
localparam MFB_LH_FLAGGED_LSB = 136;
localparam MFB_LH_REMOVED_LSB = 144;

// Cross-beam coincidence
localparam MFB_COIN_MASK_W = 8;
localparam MFB_COIN_COUNT_W = 8;
localparam MFB_COIN_TIME_W = 16;
localparam MFB_COIN_TRIAL_W = 10;
localparam MFB_COIN_BEAMS_W = 4;
localparam [1:0] MFB_COIN_MODE_OFF = 2'd0;
localparam [1:0] MFB_COIN_MODE_FLAG = 2'd1;
localparam [1:0] MFB_COIN_MODE_DROP = 2'd2;
localparam MFB_COIN_KEYS = 4 * MFB_BEAMS * MFB_TOPK;
localparam MFB_COIN_RECS = 2 * MFB_BEAMS * (MFB_TOPK + 1);
localparam MFB_COIN_LISTS = 4 * MFB_BEAMS;
localparam MFB_TRIG_W = 128;

// Context record
localparam MFB_CTX_BEATS = 64;
localparam MFB_CTX_BEAT_W = 6;
localparam MFB_CTX_DATA_W = 128;
localparam MFB_CTX_BYTES = 1024;
localparam MFB_CTX_HDR_BEAT = 0;
localparam MFB_CTX_TIME_BEAT = 1;
localparam MFB_CTX_NORM_BEAT = 2;
localparam MFB_CTX_FIR_BEAT = 8;
localparam MFB_CTX_FIR_LEVEL_BEATS = (MFB_HIST * MFB_NORM_W + 127) / 128;
localparam MFB_CTX_PEAK_BEAT = 32;
localparam MFB_PEAK_SHADOW_W = MFB_SNR_W + 5;
localparam MFB_PEAK_RAIL_W = 2;
localparam MFB_CTX_PEAK_STATE_W = 2 * MFB_Y_W + 2 + MFB_TMPL_W + MFB_GD_W + MFB_PEAK_SHADOW_W +
    MFB_PEAK_RAIL_W;
localparam MFB_CTX_PEAK_LEVEL_BEATS = (MFB_CTX_PEAK_STATE_W + 127) / 128;
localparam MFB_CTX_TRAILER_BEAT = 63;
localparam [15:0] MFB_CTX_MAGIC = 16'h4D46;
localparam MFB_CTX_SERIES_LSB = 0;
localparam MFB_CTX_EPOCH_LSB = 16;
localparam MFB_CTX_SEQ_LSB = 32;
localparam MFB_CTX_CHECK_LSB = 64;
localparam MFB_CTX_CHECK_W = 32;
localparam MFB_CTX_MAGIC_LSB = 112;

// AXI
localparam MFB_AXI_ADDR_W = 64;
localparam MFB_AXI_DATA_W = 128;
localparam MFB_AXI_ID_W = 4;
localparam MFB_AXIL_ADDR_W = 12;
localparam MFB_AXIL_DATA_W = 32;
localparam MFB_TUSER_W = 16;
localparam [1:0] MFB_AXI_RESP_OKAY = 2'b00;
localparam [1:0] MFB_AXI_RESP_SLVERR = 2'b10;
