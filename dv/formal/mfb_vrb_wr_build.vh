// Ring-buffer controller sizes for the writer's tag induction: the small build with four packets in
// flight

localparam VRB_BUILD_LARGE = 0;
localparam VRB_BEAMS = 2;
localparam VRB_CHANNELS = 16;
localparam VRB_SAMPLES = 16;
localparam VRB_TRIG_DEPTH = 4;
localparam VRB_MAX_PACKETS = 8;
localparam VRB_RD_PACKETS = 4;
localparam VRB_WR_PACKETS = 4;
