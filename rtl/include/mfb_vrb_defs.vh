// Ring-buffer controller widths, field positions and codes, included inside every module body
`include "mfb_vrb_build.vh"

// Derived sizes
localparam VRB_BEAM_W = (VRB_BEAMS > 1) ? $clog2(VRB_BEAMS) : 1;
localparam VRB_CHANNEL_W = $clog2(VRB_CHANNELS);
localparam VRB_SAMPLE_SHIFT = $clog2(VRB_SAMPLES);
localparam VRB_PACKET_BYTES = 4 * VRB_SAMPLES;
localparam VRB_PACKET_SHIFT = $clog2(VRB_PACKET_BYTES);
localparam VRB_DATA_BEATS = VRB_PACKET_BYTES / 16;
localparam VRB_BEAT_W = $clog2(VRB_DATA_BEATS + 1);
localparam VRB_INDEX_W = 64;
localparam VRB_FRAME_W = VRB_INDEX_W - VRB_SAMPLE_SHIFT;
localparam VRB_COUNT_W = $clog2(VRB_MAX_PACKETS + 1);
localparam VRB_TRIG_W = $clog2(VRB_TRIG_DEPTH + 1);

// Bus widths
localparam VRB_AXI_ADDR_W = 64;
localparam VRB_AXI_DATA_W = 128;
localparam VRB_AXI_ID_W = 4;
localparam VRB_AXIL_ADDR_W = 12;
localparam VRB_AXIL_DATA_W = 32;
localparam [1:0] VRB_AXI_RESP_OKAY = 2'b00;
localparam [1:0] VRB_AXI_RESP_SLVERR = 2'b10;
localparam [2:0] VRB_AXI_SIZE_16 = 3'd4;
localparam [1:0] VRB_AXI_BURST_INCR = 2'b01;

// Packet header beat on the voltage stream
localparam VRB_PH_INDEX_LSB = 0;
localparam VRB_PH_CHANNEL_LSB = 64;
localparam VRB_PH_CHANNEL_W = 16;
localparam VRB_PH_BEAM_LSB = 80;
localparam VRB_PH_BEAM_W = 8;
localparam VRB_PH_RESTART_BIT = 88;

// Ring tag, one 16-byte word per slot
localparam VRB_TAG_INDEX_LSB = 0;
localparam VRB_TAG_CHANNEL_LSB = 64;
localparam VRB_TAG_BEAM_LSB = 80;
localparam VRB_TAG_EPOCH_LSB = 88;
localparam VRB_TAG_RESTARTS_LSB = 104;
localparam VRB_TAG_MAGIC_LSB = 112;
localparam [15:0] VRB_TAG_MAGIC = 16'h5654;
localparam VRB_EPOCH_W = 16;
localparam VRB_RESTARTS_W = 8;
localparam VRB_GEN_W = VRB_EPOCH_W + VRB_RESTARTS_W;

// Trigger words of the matched-filter bank
localparam VRB_TW1_FRAC_LSB = 0;
localparam VRB_TW1_LEVEL_LSB = 24;
localparam VRB_TW1_TRIAL_LSB = 40;
localparam VRB_TW1_BEAM_LSB = 50;
localparam VRB_TOA_W = 68;
localparam VRB_LEVEL_W = 3;
localparam VRB_TRIAL_W = 10;

// Window arithmetic
localparam VRB_RATIO_W = 24;
localparam VRB_RATIO_FRAC = 8;
localparam VRB_DELAY_W = 24;
localparam VRB_DELAY_FRAC = 8;
localparam VRB_PRE_W = 32;
localparam VRB_WAIT_W = 32;
localparam VRB_F_W = 5;
localparam VRB_F_MIN = 2;
localparam VRB_F_MAX = 24;

// Dump stream beat kinds in tuser
localparam [1:0] VRB_KIND_DATA = 2'd0;
localparam [1:0] VRB_KIND_HEADER = 2'd1;
localparam [1:0] VRB_KIND_PACKET = 2'd2;
localparam [1:0] VRB_KIND_TRAILER = 2'd3;

// Packet states
localparam VRB_STATE_W = 3;
localparam [2:0] VRB_STATE_VALID = 3'd0;
localparam [2:0] VRB_STATE_EXPIRED = 3'd1;
localparam [2:0] VRB_STATE_MISSING = 3'd2;
localparam [2:0] VRB_STATE_UNWRITTEN = 3'd3;
localparam [2:0] VRB_STATE_READ_ERROR = 3'd4;

// Dump packet header beat
localparam VRB_DP_INDEX_LSB = 0;
localparam VRB_DP_CHANNEL_LSB = 64;
localparam VRB_DP_BEAM_LSB = 80;
localparam VRB_DP_STATE_LSB = 88;

// Dump trailer beat
localparam VRB_DT_VALID_LSB = 0;
localparam VRB_DT_EXPIRED_LSB = 16;
localparam VRB_DT_MISSING_LSB = 32;
localparam VRB_DT_UNWRITTEN_LSB = 48;
localparam VRB_DT_READ_ERROR_LSB = 64;
localparam VRB_DT_CUT_BIT = 80;
localparam VRB_DT_SEQUENCE_LSB = 96;
localparam VRB_DT_COUNT_W = 16;
localparam VRB_SEQUENCE_W = 32;

// Register addresses
localparam [11:0] VRB_REG_ID = 12'h000;
localparam [11:0] VRB_REG_SIZE0 = 12'h004;
localparam [11:0] VRB_REG_SIZE1 = 12'h008;
localparam [11:0] VRB_REG_CTRL = 12'h010;
localparam [11:0] VRB_REG_STATUS = 12'h014;
localparam [11:0] VRB_REG_EPOCH = 12'h018;
localparam [11:0] VRB_REG_F = 12'h01C;
localparam [11:0] VRB_REG_DATA_BASE_LO = 12'h020;
localparam [11:0] VRB_REG_DATA_BASE_HI = 12'h024;
localparam [11:0] VRB_REG_TAG_BASE_LO = 12'h028;
localparam [11:0] VRB_REG_TAG_BASE_HI = 12'h02C;
localparam [11:0] VRB_REG_RATIO = 12'h030;
localparam [11:0] VRB_REG_OFFSET_LO = 12'h034;
localparam [11:0] VRB_REG_OFFSET_HI = 12'h038;
localparam [11:0] VRB_REG_PRE = 12'h03C;
localparam [11:0] VRB_REG_POST = 12'h040;
localparam [11:0] VRB_REG_WAIT_LIMIT = 12'h044;
localparam [11:0] VRB_REG_DELAY_INDEX = 12'h048;
localparam [11:0] VRB_REG_DELAY_DATA = 12'h04C;
localparam [11:0] VRB_REG_IRQ_ENABLE = 12'h050;
localparam [11:0] VRB_REG_IRQ_STATUS = 12'h054;
localparam [11:0] VRB_REG_COUNTERS = 12'h100;
localparam [15:0] VRB_ID_MAGIC = 16'h5652;

// Counters, in address order from VRB_REG_COUNTERS
localparam VRB_CNT_PKT = 0;
localparam VRB_CNT_PKT_ROOM = 1;
localparam VRB_CNT_PKT_LATE = 2;
localparam VRB_CNT_PKT_GAP = 3;
localparam VRB_CNT_FRAMING = 4;
localparam VRB_CNT_PKT_IDLE = 5;
localparam VRB_CNT_TRIG = 6;
localparam VRB_CNT_TRIG_DROP = 7;
localparam VRB_CNT_DUMP = 8;
localparam VRB_CNT_VALID = 9;
localparam VRB_CNT_EXPIRED = 10;
localparam VRB_CNT_MISSING = 11;
localparam VRB_CNT_UNWRITTEN = 12;
localparam VRB_CNT_READ_ERROR = 13;
localparam VRB_CNT_WR_ERR = 14;
localparam VRB_CNT_RD_ERR = 15;
localparam VRB_CNT_CUT = 16;
localparam VRB_COUNTERS = 17;

// Interrupt status bits
localparam VRB_IRQ_DUMP = 0;
localparam VRB_IRQ_DROP = 1;
localparam VRB_IRQ_ERROR = 2;
localparam VRB_IRQ_W = 3;
