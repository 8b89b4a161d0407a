// FDMT front end sizes for the second stage's proofs: two beams, two sub-bands of four channels,
// blocks of 128 with eight trials, rings of 512 and caches of 24 beats

localparam FDMT_BUILD_LARGE = 0;
localparam FDMT_BEAMS = 2;
localparam FDMT_CHANNELS = 8;
localparam FDMT_TRIALS = 8;
localparam FDMT_BLOCK = 128;
localparam FDMT_LEVELS = 2;
localparam FDMT_SUBBANDS = 2;
localparam FDMT_RING = 512;
localparam FDMT_INIT_MAX = 4;
localparam FDMT_CACHE_BEATS = 24;

localparam [47:0] FDMT_ROWS_CAP = {16'd8, 16'd8, 16'd8};

localparam [47:0] FDMT_SHIFT_CAP = {16'd4, 16'd4, 16'd0};
