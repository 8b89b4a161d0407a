// Ring-buffer controller sizes for the reader's proof: two channels, two data beats a packet,
// two reads ahead

localparam VRB_BUILD_LARGE = 0;
localparam VRB_BEAMS = 2;
localparam VRB_CHANNELS = 2;
localparam VRB_SAMPLES = 8;
localparam VRB_TRIG_DEPTH = 2;
localparam VRB_MAX_PACKETS = 4;
localparam VRB_RD_PACKETS = 2;
localparam VRB_WR_PACKETS = 2;
