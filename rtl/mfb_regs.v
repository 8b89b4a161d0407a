// Register file: AXI4-Lite slave, configuration and threshold banks and the coefficient
// window. The bank swaps, the drain and the interrupt status sit in mfb_regs_ctrl and the
// counters in mfb_regs_count, beside it in the top level. Reads take three clocks so that a
// coefficient read can go through the filter bank's registered read port. Writes are checked
// in one clock and committed in the next, and the response follows the commit.
module mfb_regs (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    regs_enable,
    regs_active_beams,
    regs_active_trials,
    regs_bank_next,
    regs_ctx_base,
    regs_epoch,
    regs_thr_bank0,
    regs_thr_bank1,
    regs_ring_base,
    regs_ring_size,
    regs_ring_tail,
    regs_ring_reset,
    regs_coin_mode,
    regs_coin_veto,
    regs_coin_time,
    regs_coin_trial,
    regs_coin_beams,
    regs_coef_wr_valid,
    regs_coef_wr_bank,
    regs_coef_wr_addr,
    regs_coef_wr_data,
    regs_coef_rd_valid,
    regs_coef_rd_bank,
    regs_coef_rd_addr,
    fir_coef_rd_data,
    regs_enable_rise,
    regs_swap_request,
    regs_irq_clear,
    regs_irq_enable,
    regs_count_clear,
    regs_count_index,
    regs_swap_pending,
    regs_idle,
    regs_irq_status,
    regs_count_value,
    out_ring_head
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [MFB_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [MFB_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [MFB_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [MFB_AXIL_DATA_W-1:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;

  // Configuration
  output reg regs_enable;
  output reg [3:0] regs_active_beams;
  output reg [10:0] regs_active_trials;
  output wire [63:0] regs_ctx_base;
  output reg [15:0] regs_epoch;
  output wire [MFB_THR_W-1:0] regs_thr_bank0;
  output wire [MFB_THR_W-1:0] regs_thr_bank1;
  output wire [63:0] regs_ring_base;
  output reg [20:0] regs_ring_size;
  output reg [20:0] regs_ring_tail;
  output reg regs_ring_reset;
  output reg [1:0] regs_coin_mode;
  output reg regs_coin_veto;
  output reg [MFB_COIN_TIME_W-1:0] regs_coin_time;
  output reg [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;
  output reg [MFB_COIN_BEAMS_W-1:0] regs_coin_beams;

  // Coefficient window into the filter bank
  output reg regs_coef_wr_valid;
  output reg regs_coef_wr_bank;
  output reg [8:0] regs_coef_wr_addr;
  output reg [MFB_COEF_W-1:0] regs_coef_wr_data;
  output wire regs_coef_rd_valid;
  output wire regs_coef_rd_bank;
  output wire [8:0] regs_coef_rd_addr;
  input wire [MFB_COEF_W-1:0] fir_coef_rd_data;

  // Control and counters
  output wire regs_enable_rise;
  output wire regs_swap_request;
  output wire [5:0] regs_irq_clear;
  output reg [5:0] regs_irq_enable;
  output wire regs_count_clear;
  output wire [4:0] regs_count_index;
  input wire regs_bank_next;
  input wire regs_swap_pending;
  input wire regs_idle;
  input wire [5:0] regs_irq_status;
  input wire [31:0] regs_count_value;
  input wire [20:0] out_ring_head;

  // Register addresses
  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_SIZE0 = 12'h004;
  localparam [11:0] ADDR_SIZE1 = 12'h008;
  localparam [11:0] ADDR_SIZE2 = 12'h00C;
  localparam [11:0] ADDR_CTRL = 12'h010;
  localparam [11:0] ADDR_STATUS = 12'h014;
  localparam [11:0] ADDR_EPOCH = 12'h018;
  localparam [11:0] ADDR_ACTIVE = 12'h01C;
  localparam [11:0] ADDR_CTX_BASE_LO = 12'h020;
  localparam [11:0] ADDR_CTX_BASE_HI = 12'h024;
  localparam [11:0] ADDR_RING_BASE_LO = 12'h028;
  localparam [11:0] ADDR_RING_BASE_HI = 12'h02C;
  localparam [11:0] ADDR_RING_SIZE = 12'h030;
  localparam [11:0] ADDR_RING_HEAD = 12'h034;
  localparam [11:0] ADDR_RING_TAIL = 12'h038;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h03C;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h040;
  localparam [11:0] ADDR_COIN_CTRL = 12'h050;
  localparam [11:0] ADDR_COIN_TIME = 12'h054;
  localparam [11:0] ADDR_COIN_TRIAL = 12'h058;
  localparam [11:0] ADDR_COIN_BEAMS = 12'h05C;
  localparam [11:0] ADDR_THR_BANK0 = 12'h080;
  localparam [11:0] ADDR_THR_BANK1 = 12'h0A0;
  localparam [11:0] ADDR_COUNTERS = 12'h100;
  localparam [11:0] ADDR_GD = 12'h400;
  localparam [11:0] ADDR_COEF = 12'h800;

  // Register fields
  localparam CTRL_ENABLE_BIT = 0;
  localparam CTRL_SWAP_BIT = 1;
  localparam CTRL_CLEAR_BIT = 4;
  localparam COIN_VETO_BIT = 4;
  localparam IRQ_W = 6;
  localparam RING_W = 21;
  localparam RING_INDEX_W = 20;
  localparam THR_FIELDS = 6;
  localparam COUNTERS = 24;
  localparam [15:0] ID_MAGIC = 16'h4D46;
  localparam [7:0] ID_VERSION = 8'd1;

  // Write steps
  localparam [2:0] WR_IDLE = 3'd0;
  localparam [2:0] WR_CHECK = 3'd1;
  localparam [2:0] WR_VALUE = 3'd2;
  localparam [2:0] WR_MERGE = 3'd3;
  localparam [2:0] WR_COMMIT = 3'd4;

  localparam [MFB_THR_W-1:0] THR_RESET = {16'd16, 4'd3, 4'd3, 16'd16, 20'h01400, 20'h00A00};
  localparam [MFB_COIN_TIME_W-1:0] COIN_TIME_RESET = 16;
  localparam [MFB_COIN_TRIAL_W-1:0] COIN_TRIAL_RESET = 2;
  localparam [MFB_COIN_BEAMS_W-1:0] COIN_BEAMS_RESET = MFB_BUILD_LARGE ? 3 : 1;
  localparam [MFB_COIN_BEAMS_W-1:0] COIN_BEAMS_MAX = MFB_BEAMS - 1;

  // Outputs held in registers
  reg [63:10] ctx_base;
  reg [63:5] ring_base;
  reg [MFB_THR_W-1:0] thr_bank[0:1];

  assign regs_ctx_base  = {ctx_base, 10'd0};
  assign regs_ring_base = {ring_base, 5'd0};
  assign regs_thr_bank0 = thr_bank[0];
  assign regs_thr_bank1 = thr_bank[1];

  // Ports open one clock after reset so that nothing is taken in the reset clock
  reg axil_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_live <= 1'b0;
    end else begin
      axil_live <= 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Address decode, shared by the read and write paths
  // ------------------------------------------------------------------

  localparam [7:0] TEMPLATES = MFB_TEMPLATES;
  localparam [7:0] TAPS = MFB_TAPS;
  localparam [3:0] KIND_NONE = 4'd0;
  localparam [3:0] KIND_NAMED = 4'd1;
  localparam [3:0] KIND_THR = 4'd2;
  localparam [3:0] KIND_COUNTER = 4'd3;
  localparam [3:0] KIND_GD = 4'd4;
  localparam [3:0] KIND_COEF = 4'd5;

  // Byte addresses with their two low bits ignored
  function [3:0] decode_kind;
    input [11:2] word;
    begin
      if (word[11:7] == 5'd0 && (word[6:2] <= ADDR_IRQ_STATUS[6:2] ||
          (word[6:2] >= ADDR_COIN_CTRL[6:2] && word[6:2] <= ADDR_COIN_BEAMS[6:2]))) begin
        decode_kind = KIND_NAMED;
      end else if ((word[11:5] == ADDR_THR_BANK0[11:5] || word[11:5] == ADDR_THR_BANK1[11:5]) &&
                   word[4:2] < THR_FIELDS) begin
        decode_kind = KIND_THR;
      end else if (word[11:8] == ADDR_COUNTERS[11:8] && word[7:2] < COUNTERS) begin
        decode_kind = KIND_COUNTER;
      end else if (word[11:10] == ADDR_GD[11:10] && word[9:2] < TEMPLATES) begin
        decode_kind = KIND_GD;
      end else if (word[11:10] == ADDR_COEF[11:10] && {5'd0, word[9:7]} < TEMPLATES &&
                   {3'd0, word[6:2]} < TAPS) begin
        decode_kind = KIND_COEF;
      end else begin
        decode_kind = KIND_NONE;
      end
    end
  endfunction

  // Window address towards the filter bank: GD select, template, tap
  function [8:0] window_addr;
    input [9:2] word;
    input is_coef;
    begin
      if (is_coef) begin
        window_addr = {1'b0, word[9:7], word[6:2]};
      end else begin
        window_addr = {1'b1, word[4:2], 5'd0};
      end
    end
  endfunction

  // Ring fill: distance from tail forward to head, counting a lap with the wrap bit
  function signed [RING_W+1:0] ring_distance;
    input [RING_W-1:0] to;
    input [RING_W-1:0] from;
    input [RING_W-1:0] size;
    begin
      ring_distance = $signed({3'b000, to[RING_INDEX_W-1:0]}) -
          $signed({3'b000, from[RING_INDEX_W-1:0]});
      if (to[RING_INDEX_W] != from[RING_INDEX_W]) begin
        ring_distance = ring_distance + $signed({2'b00, size});
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Read path
  // ------------------------------------------------------------------

  reg aw_held;
  reg [11:2] aw_addr;
  reg rd_busy;
  reg rd_step;
  reg [11:2] rd_addr;
  reg [3:0] rd_kind;
  reg [31:0] rd_value_q;

  assign s_axil_arready = axil_live && !rd_busy && !s_axil_rvalid;
  wire rd_accept = s_axil_arvalid && s_axil_arready;

  // Partial writes of the window read the current word first. The read path has the port
  // whenever both want it in the same clock.
  wire rd_window_read = rd_busy && !rd_step && (rd_kind == KIND_GD || rd_kind == KIND_COEF);
  wire wr_window_read;
  wire [11:2] window_read_addr = rd_window_read ? rd_addr[11:2] : aw_addr[11:2];

  assign regs_coef_rd_valid = rd_window_read || wr_window_read;
  assign regs_coef_rd_bank  = !regs_bank_next;
  assign regs_coef_rd_addr  = window_addr(window_read_addr[9:2], window_read_addr[11]);

  // Read multiplexer
  wire [20:0] ring_head = out_ring_head;
  reg  [31:0] rd_value;

  always @* begin
    rd_value = 32'd0;
    case (rd_kind)
      KIND_NAMED: begin
        case ({
          rd_addr[11:2], 2'b00
        })
          ADDR_ID: rd_value = {ID_MAGIC, 7'd0, MFB_BUILD_LARGE[0], ID_VERSION};
          ADDR_SIZE0: rd_value = {MFB_LEVELS[7:0], MFB_TRIALS[15:0], MFB_BEAMS[7:0]};
          ADDR_SIZE1: rd_value = {MFB_TAPS[7:0], MFB_TEMPLATES[7:0], MFB_BLOCK[15:0]};
          ADDR_SIZE2:
          rd_value = {MFB_CARRY[7:0], MFB_TAU_STATES[7:0], MFB_OPEN[7:0], MFB_TOPK[7:0]};
          ADDR_CTRL: rd_value = {30'd0, regs_swap_pending, regs_enable};
          ADDR_STATUS:
          rd_value = {28'd0, regs_enable, regs_swap_pending, regs_bank_next, regs_idle};
          ADDR_EPOCH: rd_value = {16'd0, regs_epoch};
          ADDR_ACTIVE: rd_value = {5'd0, regs_active_trials, 12'd0, regs_active_beams};
          ADDR_CTX_BASE_LO: rd_value = {ctx_base[31:10], 10'd0};
          ADDR_CTX_BASE_HI: rd_value = ctx_base[63:32];
          ADDR_RING_BASE_LO: rd_value = {ring_base[31:5], 5'd0};
          ADDR_RING_BASE_HI: rd_value = ring_base[63:32];
          ADDR_RING_SIZE: rd_value = {11'd0, regs_ring_size};
          ADDR_RING_HEAD: rd_value = {11'd0, ring_head};
          ADDR_RING_TAIL: rd_value = {11'd0, regs_ring_tail};
          ADDR_IRQ_ENABLE: rd_value = {26'd0, regs_irq_enable};
          ADDR_IRQ_STATUS: rd_value = {26'd0, regs_irq_status};
          ADDR_COIN_CTRL: rd_value = {27'd0, regs_coin_veto, 2'd0, regs_coin_mode};
          ADDR_COIN_TIME: rd_value = {16'd0, regs_coin_time};
          ADDR_COIN_TRIAL: rd_value = {22'd0, regs_coin_trial};
          ADDR_COIN_BEAMS: rd_value = {28'd0, regs_coin_beams};
          default: rd_value = 32'd0;
        endcase
      end
      KIND_THR: begin
        case (rd_addr[4:2])
          3'd0: rd_value = {12'd0, thr_bank[rd_addr[5]][MFB_THR_DET_LSB+:MFB_SNR_W]};
          3'd1: rd_value = {12'd0, thr_bank[rd_addr[5]][MFB_THR_TRIG_LSB+:MFB_SNR_W]};
          3'd2: rd_value = {16'd0, thr_bank[rd_addr[5]][MFB_THR_LINK_LSB+:MFB_LINK_W]};
          3'd3: rd_value = {28'd0, thr_bank[rd_addr[5]][MFB_THR_CLIPK_LSB+:MFB_CLIPK_W]};
          3'd4: rd_value = {28'd0, thr_bank[rd_addr[5]][MFB_THR_SHIFT_LSB+:MFB_SHIFT_W]};
          default: rd_value = {16'd0, thr_bank[rd_addr[5]][MFB_THR_FLOOR_LSB+:MFB_FLOOR_W]};
        endcase
      end
      KIND_COUNTER: rd_value = regs_count_value;
      default: rd_value = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy <= 1'b0;
      rd_step <= 1'b0;
      rd_addr <= 10'd0;
      rd_kind <= KIND_NONE;
      rd_value_q <= 32'd0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= 32'd0;
      s_axil_rresp <= MFB_AXI_RESP_OKAY;
    end else begin
      if (rd_accept) begin
        rd_busy <= 1'b1;
        rd_step <= 1'b0;
        rd_addr <= s_axil_araddr[11:2];
        rd_kind <= decode_kind(s_axil_araddr[11:2]);
      end else if (rd_busy && !rd_step) begin
        rd_step <= 1'b1;
        rd_value_q <= rd_value;
      end else if (rd_busy) begin
        rd_busy <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rresp <= (rd_kind == KIND_NONE) ? MFB_AXI_RESP_SLVERR : MFB_AXI_RESP_OKAY;
        if (rd_kind == KIND_GD) begin
          s_axil_rdata <= {23'd0, fir_coef_rd_data[MFB_GD_W-1:0]};
        end else if (rd_kind == KIND_COEF) begin
          s_axil_rdata <= {20'd0, fir_coef_rd_data};
        end else begin
          s_axil_rdata <= rd_value_q;
        end
      end

      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Write path
  // ------------------------------------------------------------------

  reg w_held;
  reg [31:0] w_data;
  reg [3:0] w_strb;
  reg [2:0] wr_state;
  reg [3:0] wr_kind;
  reg [31:0] wr_mask;
  reg [31:0] wr_value;
  reg wr_ok;

  assign s_axil_awready = axil_live && !aw_held;
  assign s_axil_wready  = axil_live && !w_held;

  wire [31:0] strobe_mask = {{8{w_strb[3]}}, {8{w_strb[2]}}, {8{w_strb[1]}}, {8{w_strb[0]}}};
  wire [31:0] strobed = w_data & strobe_mask;

  // Current value of the addressed register, for merging partial strobes
  reg  [31:0] wr_old;

  always @* begin
    wr_old = 32'd0;
    case ({
      aw_addr[11:2], 2'b00
    })
      ADDR_CTRL: wr_old = {31'd0, regs_enable};
      ADDR_EPOCH: wr_old = {16'd0, regs_epoch};
      ADDR_ACTIVE: wr_old = {5'd0, regs_active_trials, 12'd0, regs_active_beams};
      ADDR_CTX_BASE_LO: wr_old = {ctx_base[31:10], 10'd0};
      ADDR_CTX_BASE_HI: wr_old = ctx_base[63:32];
      ADDR_RING_BASE_LO: wr_old = {ring_base[31:5], 5'd0};
      ADDR_RING_BASE_HI: wr_old = ring_base[63:32];
      ADDR_RING_SIZE: wr_old = {11'd0, regs_ring_size};
      ADDR_RING_TAIL: wr_old = {11'd0, regs_ring_tail};
      ADDR_IRQ_ENABLE: wr_old = {26'd0, regs_irq_enable};
      ADDR_COIN_CTRL: wr_old = {27'd0, regs_coin_veto, 2'd0, regs_coin_mode};
      ADDR_COIN_TIME: wr_old = {16'd0, regs_coin_time};
      ADDR_COIN_TRIAL: wr_old = {22'd0, regs_coin_trial};
      ADDR_COIN_BEAMS: wr_old = {28'd0, regs_coin_beams};
      default: wr_old = 32'd0;
    endcase
    if (wr_kind == KIND_THR) begin
      case (aw_addr[4:2])
        3'd0: wr_old = {12'd0, thr_bank[aw_addr[5]][MFB_THR_DET_LSB+:MFB_SNR_W]};
        3'd1: wr_old = {12'd0, thr_bank[aw_addr[5]][MFB_THR_TRIG_LSB+:MFB_SNR_W]};
        3'd2: wr_old = {16'd0, thr_bank[aw_addr[5]][MFB_THR_LINK_LSB+:MFB_LINK_W]};
        3'd3: wr_old = {28'd0, thr_bank[aw_addr[5]][MFB_THR_CLIPK_LSB+:MFB_CLIPK_W]};
        3'd4: wr_old = {28'd0, thr_bank[aw_addr[5]][MFB_THR_SHIFT_LSB+:MFB_SHIFT_W]};
        default: wr_old = {16'd0, thr_bank[aw_addr[5]][MFB_THR_FLOOR_LSB+:MFB_FLOOR_W]};
      endcase
    end
  end

  wire [31:0] wr_merged = (wr_old & ~strobe_mask) | strobed;

  // Tail move: forward by no more than the fill, inside the ring. The step is taken from the
  // merged value a clock after the check, to keep the address decode and the strobe merge out
  // of the ring arithmetic. Only a write changes the tail and the size, so the result is the
  // same, while the fill is still taken in the checking clock.
  wire signed [RING_W+1:0] tail_step = ring_distance(
      wr_value[RING_W-1:0], regs_ring_tail, regs_ring_size
  );
  wire signed [RING_W+1:0] ring_fill = ring_distance(ring_head, regs_ring_tail, regs_ring_size);
  reg signed [RING_W+1:0] tail_step_q;
  reg signed [RING_W+1:0] ring_fill_q;
  reg tail_inside_q;

  // Rule of each register, checked against the state of the accepting clock. The limits on the
  // written value are checked in the next clock.
  reg wr_allowed;
  reg value_ok;

  always @* begin
    wr_allowed = 1'b0;
    case (wr_kind)
      KIND_NAMED: begin
        case ({
          aw_addr[11:2], 2'b00
        })
          ADDR_CTRL:
          wr_allowed = !(strobe_mask[CTRL_ENABLE_BIT] && w_data[CTRL_ENABLE_BIT] &&
              !regs_enable && !regs_idle);
          ADDR_IRQ_ENABLE, ADDR_IRQ_STATUS, ADDR_RING_TAIL: wr_allowed = 1'b1;
          ADDR_EPOCH, ADDR_CTX_BASE_LO, ADDR_CTX_BASE_HI, ADDR_RING_BASE_LO, ADDR_RING_BASE_HI:
          wr_allowed = regs_idle;
          ADDR_ACTIVE, ADDR_RING_SIZE: wr_allowed = regs_idle;
          ADDR_COIN_CTRL, ADDR_COIN_TIME, ADDR_COIN_TRIAL, ADDR_COIN_BEAMS: wr_allowed = regs_idle;
          default: wr_allowed = 1'b0;
        endcase
      end
      KIND_THR: wr_allowed = !regs_swap_pending && (aw_addr[5] != regs_bank_next || regs_idle);
      KIND_GD, KIND_COEF: wr_allowed = !regs_swap_pending;
      default: wr_allowed = 1'b0;
    endcase
  end

  always @* begin
    value_ok = 1'b1;
    if (wr_kind == KIND_NAMED) begin
      case ({
        aw_addr[11:2], 2'b00
      })
        ADDR_ACTIVE:
        value_ok = (wr_value[3:0] != 4'd0) && (wr_value[3:0] <= MFB_BEAMS) &&
            (wr_value[26:16] != 11'd0) && (wr_value[26:16] <= MFB_TRIALS);
        ADDR_RING_SIZE: value_ok = (wr_value[20:0] != 21'd1) && (wr_value[20:0] <= (21'd1 << 20));
        ADDR_COIN_CTRL: value_ok = (wr_value[1:0] != 2'd3);
        ADDR_COIN_BEAMS: value_ok = (wr_value[3:0] != 4'd0) && (wr_value[3:0] <= COIN_BEAMS_MAX);
        default: value_ok = 1'b1;
      endcase
    end
  end

  wire wr_start = aw_held && w_held && !s_axil_bvalid && (wr_state == WR_IDLE);
  wire wr_is_tail = ({aw_addr[11:2], 2'b00} == ADDR_RING_TAIL) && (wr_kind == KIND_NAMED);
  wire wr_window = (wr_kind == KIND_GD) || (wr_kind == KIND_COEF);
  wire wr_partial_window = wr_window && (w_strb[1:0] != 2'b11) && (w_strb[1:0] != 2'b00);
  wire wr_commit = (wr_state == WR_COMMIT);
  wire tail_ok = tail_inside_q && (tail_step_q >= 0) && (tail_step_q <= ring_fill_q);
  wire commit_ok = wr_ok && (!wr_is_tail || tail_ok);

  reg  wr_window_read_q;
  assign wr_window_read = (wr_state == WR_MERGE) && !wr_window_read_q && !rd_window_read;

  // Effects of a committed write on the named registers
  wire commit_named = wr_commit && commit_ok && (wr_kind == KIND_NAMED);
  wire [11:0] commit_addr = {aw_addr[11:2], 2'b00};
  wire write_ctrl = commit_named && (commit_addr == ADDR_CTRL);
  assign regs_swap_request = write_ctrl && wr_mask[CTRL_SWAP_BIT] && w_data[CTRL_SWAP_BIT];
  assign regs_count_clear = write_ctrl && wr_mask[CTRL_CLEAR_BIT] && w_data[CTRL_CLEAR_BIT];
  assign regs_irq_clear = (commit_named && commit_addr == ADDR_IRQ_STATUS) ?
      (w_data[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]) : {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_addr <= 10'd0;
      w_held <= 1'b0;
      w_data <= 32'd0;
      w_strb <= 4'd0;
      wr_state <= WR_IDLE;
      wr_kind <= KIND_NONE;
      wr_mask <= 32'd0;
      wr_value <= 32'd0;
      wr_ok <= 1'b0;
      wr_window_read_q <= 1'b0;
      tail_step_q <= {(RING_W + 2) {1'b0}};
      ring_fill_q <= {(RING_W + 2) {1'b0}};
      tail_inside_q <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= MFB_AXI_RESP_OKAY;
      regs_coef_wr_valid <= 1'b0;
      regs_coef_wr_bank <= 1'b0;
      regs_coef_wr_addr <= 9'd0;
      regs_coef_wr_data <= {MFB_COEF_W{1'b0}};
    end else begin
      regs_coef_wr_valid <= 1'b0;
      wr_window_read_q   <= wr_window_read;

      // Address and data channels
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr[11:2];
        wr_kind <= decode_kind(s_axil_awaddr[11:2]);
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end

      // Check, merge, commit
      case (wr_state)
        WR_IDLE: begin
          if (wr_start) begin
            wr_state <= WR_CHECK;
          end
        end
        WR_CHECK: begin
          wr_ok <= wr_allowed;
          wr_value <= wr_merged;
          wr_mask <= strobe_mask;
          ring_fill_q <= ring_fill;
          wr_state <= WR_VALUE;
        end
        WR_VALUE: begin
          wr_ok <= wr_ok && value_ok;
          tail_step_q <= tail_step;
          tail_inside_q <= (regs_ring_size != 21'd0) &&
              ({1'b0, wr_value[RING_INDEX_W-1:0]} < regs_ring_size);
          wr_state <= (wr_ok && value_ok && wr_partial_window) ? WR_MERGE : WR_COMMIT;
        end
        WR_MERGE: begin
          if (wr_window_read_q) begin
            wr_value <= ({20'd0, fir_coef_rd_data} & ~wr_mask) | (w_data & wr_mask);
            wr_state <= WR_COMMIT;
          end
        end
        default: begin
          wr_state <= WR_IDLE;
          aw_held <= 1'b0;
          w_held <= 1'b0;
          s_axil_bvalid <= 1'b1;
          s_axil_bresp <= commit_ok ? MFB_AXI_RESP_OKAY : MFB_AXI_RESP_SLVERR;
          if (commit_ok && wr_window && (wr_mask[15:0] != 16'd0)) begin
            regs_coef_wr_valid <= 1'b1;
            regs_coef_wr_bank  <= !regs_bank_next;
            regs_coef_wr_addr  <= window_addr(aw_addr[9:2], aw_addr[11]);
            regs_coef_wr_data  <= wr_value[MFB_COEF_W-1:0];
          end
        end
      endcase

      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Configuration registers
  // ------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable <= 1'b0;
      regs_epoch <= 16'd0;
      regs_active_beams <= MFB_BEAMS;
      regs_active_trials <= MFB_TRIALS;
      ctx_base <= 54'd0;
      ring_base <= 59'd0;
      regs_ring_size <= 21'd0;
      regs_ring_tail <= 21'd0;
      regs_ring_reset <= 1'b0;
      regs_irq_enable <= {IRQ_W{1'b0}};
      regs_coin_mode <= MFB_COIN_MODE_OFF;
      regs_coin_veto <= 1'b0;
      regs_coin_time <= COIN_TIME_RESET;
      regs_coin_trial <= COIN_TRIAL_RESET;
      regs_coin_beams <= COIN_BEAMS_RESET;
      thr_bank[0] <= THR_RESET;
      thr_bank[1] <= THR_RESET;
    end else begin
      regs_ring_reset <= 1'b0;

      if (commit_named) begin
        case (commit_addr)
          ADDR_CTRL: begin
            if (wr_mask[CTRL_ENABLE_BIT]) begin
              regs_enable <= wr_value[CTRL_ENABLE_BIT];
            end
          end
          ADDR_EPOCH: regs_epoch <= wr_value[15:0];
          ADDR_ACTIVE: begin
            regs_active_beams  <= wr_value[3:0];
            regs_active_trials <= wr_value[26:16];
          end
          ADDR_CTX_BASE_LO: ctx_base[31:10] <= wr_value[31:10];
          ADDR_CTX_BASE_HI: ctx_base[63:32] <= wr_value;
          ADDR_RING_BASE_LO: begin
            ring_base[31:5] <= wr_value[31:5];
            regs_ring_tail  <= 21'd0;
            regs_ring_reset <= 1'b1;
          end
          ADDR_RING_BASE_HI: begin
            ring_base[63:32] <= wr_value;
            regs_ring_tail   <= 21'd0;
            regs_ring_reset  <= 1'b1;
          end
          ADDR_RING_SIZE: begin
            regs_ring_size  <= wr_value[20:0];
            regs_ring_tail  <= 21'd0;
            regs_ring_reset <= 1'b1;
          end
          ADDR_RING_TAIL: regs_ring_tail <= wr_value[20:0];
          ADDR_IRQ_ENABLE: regs_irq_enable <= wr_value[IRQ_W-1:0];
          ADDR_COIN_CTRL: begin
            regs_coin_mode <= wr_value[1:0];
            regs_coin_veto <= wr_value[COIN_VETO_BIT];
          end
          ADDR_COIN_TIME: regs_coin_time <= wr_value[MFB_COIN_TIME_W-1:0];
          ADDR_COIN_TRIAL: regs_coin_trial <= wr_value[MFB_COIN_TRIAL_W-1:0];
          ADDR_COIN_BEAMS: regs_coin_beams <= wr_value[MFB_COIN_BEAMS_W-1:0];
          default: ;
        endcase
      end

      if (wr_commit && commit_ok && wr_kind == KIND_THR) begin
        case (aw_addr[4:2])
          3'd0: thr_bank[aw_addr[5]][MFB_THR_DET_LSB+:MFB_SNR_W] <= wr_value[MFB_SNR_W-1:0];
          3'd1: thr_bank[aw_addr[5]][MFB_THR_TRIG_LSB+:MFB_SNR_W] <= wr_value[MFB_SNR_W-1:0];
          3'd2: thr_bank[aw_addr[5]][MFB_THR_LINK_LSB+:MFB_LINK_W] <= wr_value[MFB_LINK_W-1:0];
          3'd3: thr_bank[aw_addr[5]][MFB_THR_CLIPK_LSB+:MFB_CLIPK_W] <= wr_value[MFB_CLIPK_W-1:0];
          3'd4: thr_bank[aw_addr[5]][MFB_THR_SHIFT_LSB+:MFB_SHIFT_W] <= wr_value[MFB_SHIFT_W-1:0];
          default:
          thr_bank[aw_addr[5]][MFB_THR_FLOOR_LSB+:MFB_FLOOR_W] <= wr_value[MFB_FLOOR_W-1:0];
        endcase
      end
    end
  end


  assign regs_count_index = rd_addr[6:2];

  // Enable rising with a committed write
  assign regs_enable_rise = commit_named && commit_addr == ADDR_CTRL && wr_mask[CTRL_ENABLE_BIT] &&
      wr_value[CTRL_ENABLE_BIT] && !regs_enable;

  // Protection and byte-offset bits carry no meaning here
  wire unused_inputs = ^{
      s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0], window_read_addr[10]
  };

endmodule
