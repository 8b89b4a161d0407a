// FDMT front end, small build sizes

localparam FDMT_BUILD_LARGE = 0;
localparam FDMT_BEAMS = 2;
localparam FDMT_CHANNELS = 64;
localparam FDMT_TRIALS = 16;
localparam FDMT_BLOCK = 256;
localparam FDMT_LEVELS = 3;
localparam FDMT_SUBBANDS = 8;
localparam FDMT_RING = 1024;
localparam FDMT_INIT_MAX = 4;
localparam FDMT_CACHE_BEATS = 40;

// Most rows per beam at level m (0 to FDMT_LEVELS), one 16-bit field per level, over the supported band range
localparam [63:0] FDMT_ROWS_CAP = {16'd32, 16'd32, 16'd48, 16'd80};

// Delay ring length of merge level m (1 to FDMT_LEVELS), one 16-bit field per level, field 0 unused
localparam [63:0] FDMT_SHIFT_CAP = {16'd4, 16'd4, 16'd4, 16'd0};

// Most upper (delayed) and lower (current) operand rows per beam of merge level m, field 0 unused
localparam [63:0] FDMT_UPPER_CAP = {16'd16, 16'd32, 16'd32, 16'd0};
localparam [63:0] FDMT_LOWER_CAP = {16'd32, 16'd32, 16'd48, 16'd0};
