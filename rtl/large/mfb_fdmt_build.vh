// FDMT front end, large build sizes

localparam FDMT_BUILD_LARGE = 1;
localparam FDMT_BEAMS = 8;
localparam FDMT_CHANNELS = 1024;
localparam FDMT_TRIALS = 1024;
localparam FDMT_BLOCK = 1024;
localparam FDMT_LEVELS = 4;
localparam FDMT_SUBBANDS = 64;
localparam FDMT_RING = 4096;
localparam FDMT_INIT_MAX = 4;
localparam FDMT_CACHE_BEATS = 144;

// Most rows per beam at level m (0 to FDMT_LEVELS), one 16-bit field per level, over the supported band range
localparam [79:0] FDMT_ROWS_CAP = {16'd1104, 16'd1168, 16'd1296, 16'd1552, 16'd2064};

// Delay ring length of merge level m (1 to FDMT_LEVELS), one 16-bit field per level, field 0 unused
localparam [79:0] FDMT_SHIFT_CAP = {16'd32, 16'd16, 16'd8, 16'd8, 16'd0};

// Most upper (delayed) and lower (current) operand rows per beam of merge level m, field 0 unused
localparam [79:0] FDMT_UPPER_CAP = {16'd576, 16'd640, 16'd768, 16'd1024, 16'd0};
localparam [79:0] FDMT_LOWER_CAP = {16'd608, 16'd688, 16'd848, 16'd1184, 16'd0};
