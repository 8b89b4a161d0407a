// Coincidence key store word and store sizes

localparam MFB_COIN_KEY_TIME_W = 32;
localparam MFB_KEY_BEAM_LSB = 0;
localparam MFB_KEY_INDEX_LSB = MFB_KEY_BEAM_LSB + MFB_BEAM_W;
localparam MFB_KEY_TIME_LSB = MFB_KEY_INDEX_LSB + MFB_INDEX_W;
localparam MFB_KEY_LO_LSB = MFB_KEY_TIME_LSB + MFB_COIN_KEY_TIME_W;
localparam MFB_KEY_HI_LSB = MFB_KEY_LO_LSB + MFB_TRIAL_W;
localparam MFB_KEY_MASK_LSB = MFB_KEY_HI_LSB + MFB_TRIAL_W;
localparam MFB_KEY_EXPIRED_BIT = MFB_KEY_MASK_LSB + MFB_COIN_MASK_W;
localparam MFB_KEY_W = MFB_KEY_EXPIRED_BIT + 1;

// Store pointers. The key store and the list queue wrap as powers of two.
localparam MFB_KEY_PTR_W = $clog2(MFB_COIN_KEYS);
localparam MFB_REC_PTR_W = $clog2(MFB_COIN_RECS);
localparam MFB_LIST_PTR_W = $clog2(MFB_COIN_LISTS);
localparam MFB_COIN_N_W = $clog2(MFB_TOPK + 1);
