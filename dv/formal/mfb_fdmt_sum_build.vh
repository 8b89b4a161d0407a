// FDMT front end sizes for the second stage's proofs: two beams, two sub-bands of four channels,
// blocks of 32 with eight trials, rings of 128 and caches of six beats

localparam FDMT_BUILD_LARGE = 0;
localparam FDMT_BEAMS = 2;
localparam FDMT_CHANNELS = 8;
localparam FDMT_TRIALS = 8;
localparam FDMT_BLOCK = 32;
localparam FDMT_LEVELS = 2;
localparam FDMT_SUBBANDS = 2;
localparam FDMT_RING = 128;
localparam FDMT_INIT_MAX = 4;
localparam FDMT_CACHE_BEATS = 6;

localparam [47:0] FDMT_ROWS_CAP = {16'd16, 16'd16, 16'd16};

localparam [47:0] FDMT_SHIFT_CAP = {16'd4, 16'd4, 16'd0};
