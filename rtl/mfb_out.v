// Ring writer and trigger stream. A list is taken from the coincidence stage one record at a
// time. Its header decides whether the whole list fits in the ring, and if it does, every record
// is written as its own two-beat burst and the head advances once the last write response is
// back. Records at or above the trigger threshold are queued as triggers whether or not the list
// fits, and a full trigger queue drops them, so neither output can hold up the other. With
// coincidence on, the triggers come from the stage's own trigger port instead of the list.
module mfb_out #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_ring_base,
    regs_ring_size,
    regs_ring_tail,
    regs_ring_reset,
    regs_thr_bank0,
    regs_thr_bank1,
    regs_coin_mode,
    coin_lst_valid,
    coin_lst_ready,
    coin_lst_rec,
    coin_lst_first,
    coin_lst_last,
    coin_trg_valid,
    coin_trg_rec,
    coin_trg_bank,
    coin_trg_veto,
    m_axi_ring_awid,
    m_axi_ring_awaddr,
    m_axi_ring_awlen,
    m_axi_ring_awsize,
    m_axi_ring_awburst,
    m_axi_ring_awvalid,
    m_axi_ring_awready,
    m_axi_ring_wdata,
    m_axi_ring_wstrb,
    m_axi_ring_wlast,
    m_axi_ring_wvalid,
    m_axi_ring_wready,
    m_axi_ring_bid,
    m_axi_ring_bresp,
    m_axi_ring_bvalid,
    m_axi_ring_bready,
    m_axis_trig_tdata,
    m_axis_trig_tvalid,
    m_axis_trig_tlast,
    m_axis_trig_tready,
    out_ring_head,
    out_set_done,
    out_set_bank,
    out_irq_list,
    out_cnt_list,
    out_cnt_list_drop,
    out_cnt_cand_drop,
    out_cnt_trig,
    out_cnt_trig_drop,
    out_cnt_trig_veto,
    out_cnt_axi_err,
    out_idle
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;

  // Ring configuration
  input wire [63:0] regs_ring_base;
  input wire [20:0] regs_ring_size;
  input wire [20:0] regs_ring_tail;
  input wire regs_ring_reset;
  input wire [MFB_THR_W-1:0] regs_thr_bank0;
  input wire [MFB_THR_W-1:0] regs_thr_bank1;
  input wire [1:0] regs_coin_mode;

  // Lists from the coincidence stage
  input wire coin_lst_valid;
  output wire coin_lst_ready;
  input wire [MFB_REC_W-1:0] coin_lst_rec;
  input wire coin_lst_first;
  input wire coin_lst_last;

  // Trigger candidates from the coincidence stage, one record a clock
  input wire coin_trg_valid;
  input wire [MFB_TRIG_W-1:0] coin_trg_rec;
  input wire coin_trg_bank;
  input wire coin_trg_veto;

  // Ring master, write channels only
  output wire [AXI_ID_W-1:0] m_axi_ring_awid;
  output reg [MFB_AXI_ADDR_W-1:0] m_axi_ring_awaddr;
  output wire [7:0] m_axi_ring_awlen;
  output wire [2:0] m_axi_ring_awsize;
  output wire [1:0] m_axi_ring_awburst;
  output reg m_axi_ring_awvalid;
  input wire m_axi_ring_awready;
  output wire [MFB_AXI_DATA_W-1:0] m_axi_ring_wdata;
  output wire [15:0] m_axi_ring_wstrb;
  output wire m_axi_ring_wlast;
  output wire m_axi_ring_wvalid;
  input wire m_axi_ring_wready;
  input wire [AXI_ID_W-1:0] m_axi_ring_bid;
  input wire [1:0] m_axi_ring_bresp;
  input wire m_axi_ring_bvalid;
  output wire m_axi_ring_bready;

  // Trigger stream
  output reg [63:0] m_axis_trig_tdata;
  output wire m_axis_trig_tvalid;
  output wire m_axis_trig_tlast;
  input wire m_axis_trig_tready;

  // Status and counter events
  output wire [20:0] out_ring_head;
  output reg out_set_done;
  output reg out_set_bank;
  output reg out_irq_list;
  output reg out_cnt_list;
  output reg out_cnt_list_drop;
  output reg [7:0] out_cnt_cand_drop;
  output reg out_cnt_trig;
  output reg out_cnt_trig_drop;
  output reg out_cnt_trig_veto;
  output reg out_cnt_axi_err;
  output wire out_idle;

  localparam RING_W = 21;
  localparam INDEX_W = 20;
  localparam REC_SHIFT = 5;
  localparam OFFSET_W = INDEX_W + REC_SHIFT;
  localparam [7:0] BURST_BEATS_MINUS_1 = 8'd1;
  localparam [2:0] BEAT_SIZE_16 = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam OUTSTANDING_W = 6;
  localparam TRIG_DEPTH = 16;
  localparam TRIG_PTR_W = 4;
  localparam TRIG_W = MFB_TRIG_W;
  localparam [TRIG_PTR_W:0] TRIG_FULL = TRIG_DEPTH;
  localparam [OUTSTANDING_W-1:0] OUTSTANDING_MAX = 6'd32;
  localparam ADDR_SETTLE = 2'd2;
  localparam [1:0] HEAD_SETTLE = 2'd3;

  // Ports open one clock after reset
  reg out_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_live <= 1'b0;
    end else begin
      out_live <= 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Ring position and free space
  // ------------------------------------------------------------------

  reg [RING_W-1:0] head;
  reg [RING_W-1:0] cursor;
  reg [  RING_W:0] free_q;

  assign out_ring_head = head;

  // Free records: size minus fill, where the fill counts a lap when the wrap bits differ
  wire ring_lap = head[INDEX_W] != regs_ring_tail[INDEX_W];
  wire [RING_W:0] free_now = (ring_lap ? {(RING_W + 1) {1'b0}} : {1'b0, regs_ring_size}) +
      {2'b00, regs_ring_tail[INDEX_W-1:0]} - {2'b00, head[INDEX_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {(RING_W + 1) {1'b0}};
    end else begin
      free_q <= free_now;
    end
  end

  // The cursor steps one record at a time and wraps at the ring size
  wire [INDEX_W:0] cursor_step = {1'b0, cursor[INDEX_W-1:0]} + 1'b1;
  wire cursor_wraps = (cursor_step == regs_ring_size);
  wire [RING_W-1:0] cursor_next = cursor_wraps ? {!cursor[INDEX_W], {INDEX_W{1'b0}}} :
      {cursor[INDEX_W], cursor_step[INDEX_W-1:0]};

  // Address of the cursor record, added in two halves over two clocks
  wire [OFFSET_W-1:0] cursor_offset = {cursor[INDEX_W-1:0], {REC_SHIFT{1'b0}}};
  reg [31:0] addr_lo_s1;
  reg addr_carry_s1;
  reg [31:0] addr_hi_s1;
  reg [MFB_AXI_ADDR_W-1:0] addr_s2;
  reg [1:0] addr_age;
  wire addr_ready = (addr_age == ADDR_SETTLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_lo_s1 <= 32'd0;
      addr_carry_s1 <= 1'b0;
      addr_hi_s1 <= 32'd0;
      addr_s2 <= {MFB_AXI_ADDR_W{1'b0}};
    end else begin
      {addr_carry_s1, addr_lo_s1} <= {1'b0, regs_ring_base[31:0]} + {8'd0, cursor_offset};
      addr_hi_s1 <= regs_ring_base[63:32];
      addr_s2 <= {addr_hi_s1 + {31'd0, addr_carry_s1}, addr_lo_s1};
    end
  end

  // ------------------------------------------------------------------
  // List intake
  // ------------------------------------------------------------------

  reg list_active;
  reg list_taking;
  reg list_fits;
  reg list_bank;
  reg list_flush;
  reg [1:0] settle;
  reg hold_valid;
  reg [MFB_REC_W-1:0] hold_rec;
  reg [1:0] w_sent;
  reg aw_sent;
  reg [OUTSTANDING_W-1:0] outstanding;

  wire [7:0] header_count = coin_lst_rec[MFB_LH_COUNT_LSB+:8];
  wire header_bank = coin_lst_rec[MFB_LH_CBANK_BIT];
  wire header_flush = coin_lst_rec[MFB_LH_FLUSH_BIT];
  wire header_fits = (regs_ring_size != {RING_W{1'b0}}) &&
      (free_q > {{(RING_W - 7) {1'b0}}, header_count});

  // A list that fits waits for the record ahead of it and for its address. A dropped list
  // only feeds the trigger queue, so it flows at one record a clock.
  wire take_header = !list_active && (settle == 2'd0) && addr_ready;
  wire take_record = list_taking &&
      (!list_fits || (!hold_valid && addr_ready && outstanding < OUTSTANDING_MAX));
  assign coin_lst_ready = out_live && (take_header || take_record);

  wire accept = coin_lst_valid && coin_lst_ready;
  wire accept_header = accept && !list_active && coin_lst_first;
  wire accept_write = accept && (list_active ? list_fits : (coin_lst_first && header_fits));

  // AXI handshakes
  wire aw_done = m_axi_ring_awvalid && m_axi_ring_awready;
  wire w_done = m_axi_ring_wvalid && m_axi_ring_wready;
  wire b_done = m_axi_ring_bvalid && m_axi_ring_bready;
  wire hold_done = hold_valid && (aw_sent || aw_done) &&
      ((w_sent == 2'd2) || (w_sent == 2'd1 && w_done));
  wire list_finish = list_active && !list_taking && !hold_valid && !m_axi_ring_awvalid &&
      (outstanding == {OUTSTANDING_W{1'b0}});

  assign m_axi_ring_awid = {AXI_ID_W{1'b0}};
  assign m_axi_ring_awlen = BURST_BEATS_MINUS_1;
  assign m_axi_ring_awsize = BEAT_SIZE_16;
  assign m_axi_ring_awburst = BURST_INCR;
  assign m_axi_ring_wvalid = hold_valid && (w_sent != 2'd2);
  assign m_axi_ring_wdata = (w_sent == 2'd0) ? hold_rec[127:0] : hold_rec[255:128];
  assign m_axi_ring_wlast = (w_sent == 2'd1);
  assign m_axi_ring_wstrb = 16'hFFFF;
  assign m_axi_ring_bready = out_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_active <= 1'b0;
      list_taking <= 1'b0;
      list_fits <= 1'b0;
      list_bank <= 1'b0;
      list_flush <= 1'b0;
      settle <= 2'd0;
      hold_valid <= 1'b0;
      hold_rec <= {MFB_REC_W{1'b0}};
      w_sent <= 2'd0;
      aw_sent <= 1'b0;
      m_axi_ring_awvalid <= 1'b0;
      m_axi_ring_awaddr <= {MFB_AXI_ADDR_W{1'b0}};
      outstanding <= {OUTSTANDING_W{1'b0}};
      head <= {RING_W{1'b0}};
      cursor <= {RING_W{1'b0}};
      addr_age <= 2'd0;
      out_set_done <= 1'b0;
      out_set_bank <= 1'b0;
      out_irq_list <= 1'b0;
      out_cnt_list <= 1'b0;
      out_cnt_list_drop <= 1'b0;
      out_cnt_cand_drop <= 8'd0;
      out_cnt_axi_err <= 1'b0;
    end else begin
      out_set_done <= 1'b0;
      out_irq_list <= 1'b0;
      out_cnt_list <= 1'b0;
      out_cnt_list_drop <= 1'b0;
      out_cnt_cand_drop <= 8'd0;
      out_cnt_axi_err <= 1'b0;

      if (settle != 2'd0) begin
        settle <= settle - 2'd1;
      end
      if (!addr_ready) begin
        addr_age <= addr_age + 2'd1;
      end

      // Header: the fit is decided once for the whole list
      if (accept_header) begin
        list_active <= 1'b1;
        list_taking <= !coin_lst_last;
        list_fits   <= header_fits;
        list_bank   <= header_bank;
        list_flush  <= header_flush;
        if (!header_fits) begin
          out_cnt_list_drop <= 1'b1;
          out_cnt_cand_drop <= header_count;
        end
      end else if (accept && coin_lst_last) begin
        list_taking <= 1'b0;
      end

      // Record into the write buffer, with its address and the next cursor
      if (accept_write) begin
        hold_valid <= 1'b1;
        hold_rec <= coin_lst_rec;
        w_sent <= 2'd0;
        aw_sent <= 1'b0;
        m_axi_ring_awvalid <= 1'b1;
        m_axi_ring_awaddr <= addr_s2;
        cursor <= cursor_next;
        addr_age <= 2'd0;
      end else begin
        if (aw_done) begin
          m_axi_ring_awvalid <= 1'b0;
          aw_sent <= 1'b1;
        end
        if (w_done) begin
          w_sent <= w_sent + 2'd1;
        end
        if (hold_done) begin
          hold_valid <= 1'b0;
        end
      end

      // Write responses
      outstanding <= outstanding + {{(OUTSTANDING_W - 1) {1'b0}}, aw_done} -
          {{(OUTSTANDING_W - 1) {1'b0}}, b_done};
      if (b_done && m_axi_ring_bresp[1]) begin
        out_cnt_axi_err <= 1'b1;
      end

      // The head moves only after the last response of a written list
      if (list_finish) begin
        list_active <= 1'b0;
        settle <= HEAD_SETTLE;
        out_set_done <= !list_flush;
        out_set_bank <= list_bank;
        if (list_fits) begin
          head <= cursor;
          out_cnt_list <= 1'b1;
          out_irq_list <= 1'b1;
        end
      end

      if (regs_ring_reset) begin
        head <= {RING_W{1'b0}};
        cursor <= {RING_W{1'b0}};
        addr_age <= 2'd0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Trigger queue
  // ------------------------------------------------------------------

  reg [TRIG_W-1:0] trig_mem[0:TRIG_DEPTH-1];
  reg [TRIG_PTR_W-1:0] trig_wr_ptr;
  reg [TRIG_PTR_W-1:0] trig_rd_ptr;
  reg [TRIG_PTR_W:0] trig_count;
  reg trig_beat;

  wire signed [MFB_SNR_W-1:0] trig_threshold_0 = regs_thr_bank0[MFB_THR_TRIG_LSB+:MFB_SNR_W];
  wire signed [MFB_SNR_W-1:0] trig_threshold_1 = regs_thr_bank1[MFB_THR_TRIG_LSB+:MFB_SNR_W];

  // Source of the triggers. The mode changes only while idle, so the two never meet.
  wire coin_on = (regs_coin_mode != MFB_COIN_MODE_OFF);

  wire signed [MFB_SNR_W-1:0] trig_threshold = list_bank ? trig_threshold_1 : trig_threshold_0;
  wire signed [MFB_SNR_W-1:0] record_snr = coin_lst_rec[MFB_CR_SNR_LSB+:MFB_SNR_W];
  wire list_above = !coin_on && accept && list_active && (record_snr >= trig_threshold);

  wire signed [MFB_SNR_W-1:0] coin_threshold = coin_trg_bank ? trig_threshold_1 : trig_threshold_0;
  wire signed [MFB_SNR_W-1:0] coin_snr = coin_trg_rec[MFB_CR_SNR_LSB+:MFB_SNR_W];
  wire coin_above = coin_on && coin_trg_valid && (coin_snr >= coin_threshold);
  wire coin_vetoed = coin_above && coin_trg_veto;

  wire trig_candidate = list_above || (coin_above && !coin_trg_veto);
  wire [TRIG_W-1:0] trig_data = coin_on ? coin_trg_rec : coin_lst_rec[TRIG_W-1:0];
  wire trig_pop = m_axis_trig_tvalid && m_axis_trig_tready && trig_beat;
  wire trig_room = (trig_count != TRIG_FULL) || trig_pop;
  wire trig_push = trig_candidate && trig_room;

  assign m_axis_trig_tvalid = (trig_count != {(TRIG_PTR_W + 1) {1'b0}});
  assign m_axis_trig_tlast  = trig_beat;

  // The data port is a register loaded with the half that the next read pointer and beat select,
  // so that no read multiplexer sits after it. A push into that entry is forwarded.
  wire trig_take = m_axis_trig_tvalid && m_axis_trig_tready;
  wire [TRIG_PTR_W-1:0] trig_rd_ptr_next = trig_pop ? trig_rd_ptr + 1'b1 : trig_rd_ptr;
  wire trig_beat_next = trig_take ? !trig_beat : trig_beat;
  wire trig_forward = trig_push && (trig_wr_ptr == trig_rd_ptr_next);
  wire [TRIG_W-1:0] trig_head_next = trig_forward ? trig_data : trig_mem[trig_rd_ptr_next];

  always @(posedge clk) begin
    m_axis_trig_tdata <= trig_beat_next ? trig_head_next[127:64] : trig_head_next[63:0];
  end

  always @(posedge clk) begin
    if (trig_push) begin
      trig_mem[trig_wr_ptr] <= trig_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_wr_ptr <= {TRIG_PTR_W{1'b0}};
      trig_rd_ptr <= {TRIG_PTR_W{1'b0}};
      trig_count <= {(TRIG_PTR_W + 1) {1'b0}};
      trig_beat <= 1'b0;
      out_cnt_trig <= 1'b0;
      out_cnt_trig_drop <= 1'b0;
      out_cnt_trig_veto <= 1'b0;
    end else begin
      out_cnt_trig <= trig_pop;
      out_cnt_trig_drop <= trig_candidate && !trig_room;
      out_cnt_trig_veto <= coin_vetoed;
      if (trig_push) begin
        trig_wr_ptr <= trig_wr_ptr + 1'b1;
      end
      if (trig_take) begin
        trig_beat <= !trig_beat;
      end
      if (trig_pop) begin
        trig_rd_ptr <= trig_rd_ptr + 1'b1;
      end
      trig_count <= trig_count + {{TRIG_PTR_W{1'b0}}, trig_push} - {{TRIG_PTR_W{1'b0}}, trig_pop};
    end
  end

  assign out_idle = !list_active && !hold_valid && (settle == 2'd0) &&
      (outstanding == {OUTSTANDING_W{1'b0}}) && !m_axis_trig_tvalid;

  // Response IDs are not checked, since every burst carries ID zero
  wire unused_inputs = ^{
    m_axi_ring_bid,
    m_axi_ring_bresp[0],
    regs_thr_bank0[MFB_THR_W-1:MFB_THR_TRIG_LSB+MFB_SNR_W],
    regs_thr_bank0[MFB_THR_TRIG_LSB-1:0],
    regs_thr_bank1[MFB_THR_W-1:MFB_THR_TRIG_LSB+MFB_SNR_W],
    regs_thr_bank1[MFB_THR_TRIG_LSB-1:0]
  };

endmodule
