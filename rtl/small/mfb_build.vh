// Small build sizes

localparam MFB_BUILD_LARGE = 0;
localparam MFB_BEAMS = 2;
localparam MFB_TRIALS = 16;
localparam MFB_BLOCK = 256;
localparam MFB_LEVELS = 4;
localparam MFB_TEMPLATES = 4;
localparam MFB_TAPS = 16;
localparam MFB_TAU_STATES = 2;
localparam MFB_TOPK = 4;
localparam MFB_OPEN = 64;
localparam MFB_CARRY = 64;

// log2 of tau in level samples, one 3-bit field per tau state (state 0 unused)
localparam [11:0] MFB_TAU_LOG2 = {3'd0, 3'd0, 3'd1, 3'd0};
// tau state refined by the parabola, 0 when no state is interior
localparam MFB_TAU_INTERIOR = 0;

