// FDMT front end widths, field positions and codes, included inside every module body
`include "mfb_fdmt_build.vh"

// Derived sizes
localparam FDMT_BEAM_W = (FDMT_BEAMS > 1) ? $clog2(FDMT_BEAMS) : 1;
localparam FDMT_CHANNEL_W = $clog2(FDMT_CHANNELS);
localparam FDMT_TRIAL_W = $clog2(FDMT_TRIALS);
localparam FDMT_BLOCK_W = $clog2(FDMT_BLOCK);
localparam FDMT_SUBBAND_W = $clog2(FDMT_SUBBANDS);
localparam FDMT_RING_W = $clog2(FDMT_RING);
localparam FDMT_SPEC_BEATS = FDMT_CHANNELS / 8;
localparam FDMT_OUT_BEATS = FDMT_BLOCK / 4;
localparam FDMT_TILE = 8;
localparam FDMT_ROW_BYTES = 2 * FDMT_RING;
localparam FDMT_ROW_SHIFT = $clog2(FDMT_ROW_BYTES);
localparam FDMT_ROW_BEATS = FDMT_RING / 8;
localparam FDMT_ROWS_K = FDMT_ROWS_CAP[16*FDMT_LEVELS+:16];
localparam FDMT_ROWS_K_W = $clog2(FDMT_ROWS_K);
localparam FDMT_CACHE_W = $clog2(FDMT_CACHE_BEATS + 1);
localparam FDMT_INIT_W = $clog2(FDMT_INIT_MAX + 1);
localparam FDMT_INDEX_W = 64;

// Sample widths
localparam FDMT_VALUE_W = 8;
localparam FDMT_ROW_W = 16;
localparam FDMT_ROW_TERMS = 257;
localparam FDMT_SUM_W = FDMT_ROW_W + FDMT_SUBBAND_W;
localparam FDMT_OFFSET_W = 24;
localparam FDMT_DIFF_W = FDMT_OFFSET_W + 1;
localparam FDMT_SHIFT_W = 5;
localparam FDMT_OUT_W = 16;

// Plan arithmetic
localparam FDMT_Q16_W = 17;
localparam FDMT_Q16_ONE = 65536;
localparam FDMT_Q16_HALF = 32768;
localparam FDMT_NROWS_W = 11;
localparam FDMT_WINDOW_W = 16;

// Bus widths
localparam FDMT_AXI_ADDR_W = 64;
localparam FDMT_AXI_DATA_W = 128;
localparam FDMT_AXI_ID_W = 4;
localparam FDMT_AXIL_ADDR_W = 12;
localparam FDMT_AXIL_DATA_W = 32;
localparam [1:0] FDMT_AXI_RESP_OKAY = 2'b00;
localparam [1:0] FDMT_AXI_RESP_SLVERR = 2'b10;
localparam [2:0] FDMT_AXI_SIZE_16 = 3'd4;
localparam [1:0] FDMT_AXI_BURST_INCR = 2'b01;
localparam FDMT_AXI_MAX_BURST = 16;

// Spectrum header beat on the input stream
localparam FDMT_IH_HEADER_BIT = 0;
localparam FDMT_IH_BEAM_LSB = 1;
localparam FDMT_IH_BEAM_W = 3;
localparam FDMT_IH_RESTART_BIT = 4;

// Block header beat on the output stream, the bank's input format
localparam FDMT_OH_HEADER_BIT = 0;
localparam FDMT_OH_BEAM_LSB = 1;
localparam FDMT_OH_BEAM_W = 3;
localparam FDMT_OH_TRIAL_LSB = 4;
localparam FDMT_OH_TRIAL_W = 10;
localparam FDMT_OH_FIRST_BIT = 14;

// Plan tables
localparam FDMT_TABLE_W = 4;
localparam [3:0] FDMT_TABLE_INIT = 4'd0;
localparam [3:0] FDMT_TABLE_ROW = 4'd8;
localparam [3:0] FDMT_TABLE_OFFSET = 4'd9;
localparam FDMT_ENTRY_W = 16;
localparam FDMT_PI_ENTRY_LSB = 0;
localparam FDMT_PI_TABLE_LSB = 16;

// Plan entry fields
localparam FDMT_PE_INIT_LSB = 0;
localparam FDMT_PE_INIT_W = 3;
localparam FDMT_PE_RATIO_LSB = 0;
localparam FDMT_PE_ROWS_LSB = 17;
localparam FDMT_PE_W = FDMT_PE_ROWS_LSB + FDMT_NROWS_W;

// Register addresses
localparam [11:0] FDMT_REG_ID = 12'h000;
localparam [11:0] FDMT_REG_SIZE0 = 12'h004;
localparam [11:0] FDMT_REG_SIZE1 = 12'h008;
localparam [11:0] FDMT_REG_SIZE2 = 12'h00C;
localparam [11:0] FDMT_REG_CTRL = 12'h010;
localparam [11:0] FDMT_REG_STATUS = 12'h014;
localparam [11:0] FDMT_REG_ACTIVE = 12'h018;
localparam [11:0] FDMT_REG_OUT_OFFSET = 12'h01C;
localparam [11:0] FDMT_REG_OUT_SHIFT = 12'h020;
localparam [11:0] FDMT_REG_FILL = 12'h024;
localparam [11:0] FDMT_REG_BASE_LO = 12'h028;
localparam [11:0] FDMT_REG_BASE_HI = 12'h02C;
localparam [11:0] FDMT_REG_PLAN_INDEX = 12'h030;
localparam [11:0] FDMT_REG_PLAN_DATA = 12'h034;
localparam [11:0] FDMT_REG_PLAN_WINDOW = 12'h038;
localparam [11:0] FDMT_REG_PLAN_ROWS = 12'h040;
localparam [11:0] FDMT_REG_IRQ_ENABLE = 12'h060;
localparam [11:0] FDMT_REG_IRQ_STATUS = 12'h064;
localparam [11:0] FDMT_REG_COUNTERS = 12'h100;
localparam [11:0] FDMT_REG_MASK = 12'h400;
localparam [15:0] FDMT_ID_MAGIC = 16'h4644;
localparam [7:0] FDMT_ID_VERSION = 8'd1;
localparam FDMT_MASK_WORDS = FDMT_CHANNELS / 32;

// Control bits
localparam FDMT_CTRL_ENABLE = 0;
localparam FDMT_CTRL_SWAP = 1;
localparam FDMT_CTRL_CLEAR = 4;

// Status bits
localparam FDMT_STATUS_IDLE = 0;
localparam FDMT_STATUS_BANK = 1;
localparam FDMT_STATUS_PENDING = 2;
localparam FDMT_STATUS_ENABLED = 3;
localparam FDMT_STATUS_PLAN = 4;
localparam FDMT_STATUS_WERR = 5;
localparam FDMT_STATUS_RERR = 6;
localparam FDMT_STATUS_W = 7;

// Active sizes
localparam FDMT_ACTIVE_BEAMS_LSB = 0;
localparam FDMT_ACTIVE_BEAMS_W = 4;
localparam FDMT_ACTIVE_TRIALS_LSB = 16;
localparam FDMT_ACTIVE_TRIALS_W = 11;

// Counters, in address order from FDMT_REG_COUNTERS
localparam FDMT_CNT_SPECTRA = 0;
localparam FDMT_CNT_RESTART = 1;
localparam FDMT_CNT_GAP = 2;
localparam FDMT_CNT_SHORT = 3;
localparam FDMT_CNT_LONG = 4;
localparam FDMT_CNT_RANGE = 5;
localparam FDMT_CNT_DISCARD = 6;
localparam FDMT_CNT_OVERFLOW = 7;
localparam FDMT_CNT_SETS = 8;
localparam FDMT_CNT_DROP_RESTART = 9;
localparam FDMT_CNT_DROP_SWAP = 10;
localparam FDMT_CNT_DROP_OVERTAKE = 11;
localparam FDMT_CNT_DROP_ERROR = 12;
localparam FDMT_CNT_DROP_DISABLE = 13;
localparam FDMT_CNT_SATURATE = 14;
localparam FDMT_CNT_PLAN_ERR = 15;
localparam FDMT_CNT_AXI_WERR = 16;
localparam FDMT_CNT_AXI_RERR = 17;
localparam FDMT_COUNTERS = 18;

// Interrupt status bits
localparam FDMT_IRQ_PLAN = 0;
localparam FDMT_IRQ_WERR = 1;
localparam FDMT_IRQ_RERR = 2;
localparam FDMT_IRQ_DROP = 3;
localparam FDMT_IRQ_OVERFLOW = 4;
localparam FDMT_IRQ_IDLE = 5;
localparam FDMT_IRQ_W = 6;
