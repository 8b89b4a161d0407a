// Ring-buffer controller, large build sizes

localparam VRB_BUILD_LARGE = 1;
localparam VRB_BEAMS = 8;
localparam VRB_CHANNELS = 1024;
localparam VRB_SAMPLES = 64;
localparam VRB_TRIG_DEPTH = 16;
localparam VRB_MAX_PACKETS = 32;
localparam VRB_RD_PACKETS = 8;
localparam VRB_WR_PACKETS = 32;
