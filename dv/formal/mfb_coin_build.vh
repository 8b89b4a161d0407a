// Small build with one kept cluster a list, for the coincidence proofs. The stores keep their
// rules of size (keys for four periods, records for two, four lists a beam), so a full store
// is reached within the proof's depth.

localparam MFB_BUILD_LARGE = 0;
localparam MFB_BEAMS = 2;
localparam MFB_TRIALS = 16;
localparam MFB_BLOCK = 256;
localparam MFB_LEVELS = 4;
localparam MFB_TEMPLATES = 4;
localparam MFB_TAPS = 16;
localparam MFB_TAU_STATES = 2;
localparam MFB_TOPK = 1;
localparam MFB_OPEN = 64;
localparam MFB_CARRY = 64;

localparam [11:0] MFB_TAU_LOG2 = {3'd0, 3'd0, 3'd1, 3'd0};
localparam MFB_TAU_INTERIOR = 0;
