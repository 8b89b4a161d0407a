// Read-after-write order of the context manager against a free AXI memory and free units,
// with two series (beam 0, trials 0 and 1, at records 0 and 1024)
module mfb_ctx_formal (
    input logic clk,
    input logic rst_n,
    input logic ingest_hdr_valid,
    input logic ingest_hdr_trial,
    input logic m_axi_ctx_arready,
    input logic m_axi_ctx_rlast,
    input logic m_axi_ctx_rvalid,
    input logic m_axi_ctx_awready,
    input logic m_axi_ctx_wready,
    input logic m_axi_ctx_bvalid,
    input logic ctx_ser_ready,
    input logic [3:0] retire_valid,
    input logic [3:0] retire_bank
);

`include "mfb_defs.vh"

  localparam int RECORD_BEATS = 4;
  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] FETCHED = 2'd1;
  localparam logic [1:0] RUNNING = 2'd2;
  localparam logic [1:0] UNANSWERED = 2'd3;

  // Record data, responses, verdicts and descriptor fields cannot change the order, so they are fixed
  wire [127:0] m_axi_ctx_rdata = '0;
  wire [127:0] norm_wb_data = '0;
  wire [127:0] fir_wb_data = '0;
  wire [127:0] peak_wb_data = '0;
  wire [127:0] time_wb_data = '0;
  wire [15:0] regs_epoch = '0;
  wire ingest_hdr_first = 1'b0;
  wire [1:0] m_axi_ctx_rresp = 2'b00;
  wire [1:0] m_axi_ctx_bresp = 2'b00;
  wire [1:0] time_verdict = MFB_VERDICT_CONT;
  wire [MFB_DESC_W-1:0] ingest_hdr_desc = {{(MFB_DESC_W - 1) {1'b0}}, ingest_hdr_trial} << MFB_DESC_TRIAL_LSB;

  logic ingest_hdr_ready;
  logic [63:0] m_axi_ctx_araddr;
  logic m_axi_ctx_arvalid;
  logic m_axi_ctx_rready;
  logic [63:0] m_axi_ctx_awaddr;
  logic m_axi_ctx_awvalid;
  logic m_axi_ctx_wlast;
  logic m_axi_ctx_wvalid;
  logic m_axi_ctx_bready;
  logic ctx_chk_valid;
  logic ctx_ser_valid;
  logic [MFB_DESC_W-1:0] ctx_ser_desc;
  logic ctx_ser_bank;
  logic time_verdict_valid;

  // The time unit answers every verdict request two clocks later
  logic chk_delay;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_delay          <= 1'b0;
      time_verdict_valid <= 1'b0;
    end else begin
      chk_delay          <= ctx_chk_valid;
      time_verdict_valid <= chk_delay;
    end
  end

  mfb_ctx #(
      .AXI_ID_W    (4),
      .RECORD_BEATS(RECORD_BEATS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_ctx_base     (64'd0),
      .regs_epoch        (regs_epoch),
      .ingest_hdr_valid  (ingest_hdr_valid),
      .ingest_hdr_ready  (ingest_hdr_ready),
      .ingest_hdr_desc   (ingest_hdr_desc),
      .ingest_hdr_first  (ingest_hdr_first),
      .m_axi_ctx_arid    (),
      .m_axi_ctx_araddr  (m_axi_ctx_araddr),
      .m_axi_ctx_arlen   (),
      .m_axi_ctx_arsize  (),
      .m_axi_ctx_arburst (),
      .m_axi_ctx_arvalid (m_axi_ctx_arvalid),
      .m_axi_ctx_arready (m_axi_ctx_arready),
      .m_axi_ctx_rid     (4'd0),
      .m_axi_ctx_rdata   (m_axi_ctx_rdata),
      .m_axi_ctx_rresp   (m_axi_ctx_rresp),
      .m_axi_ctx_rlast   (m_axi_ctx_rlast),
      .m_axi_ctx_rvalid  (m_axi_ctx_rvalid),
      .m_axi_ctx_rready  (m_axi_ctx_rready),
      .m_axi_ctx_awid    (),
      .m_axi_ctx_awaddr  (m_axi_ctx_awaddr),
      .m_axi_ctx_awlen   (),
      .m_axi_ctx_awsize  (),
      .m_axi_ctx_awburst (),
      .m_axi_ctx_awvalid (m_axi_ctx_awvalid),
      .m_axi_ctx_awready (m_axi_ctx_awready),
      .m_axi_ctx_wdata   (),
      .m_axi_ctx_wstrb   (),
      .m_axi_ctx_wlast   (m_axi_ctx_wlast),
      .m_axi_ctx_wvalid  (m_axi_ctx_wvalid),
      .m_axi_ctx_wready  (m_axi_ctx_wready),
      .m_axi_ctx_bid     (4'd0),
      .m_axi_ctx_bresp   (m_axi_ctx_bresp),
      .m_axi_ctx_bvalid  (m_axi_ctx_bvalid),
      .m_axi_ctx_bready  (m_axi_ctx_bready),
      .ctx_ld_valid      (),
      .ctx_ld_bank       (),
      .ctx_ld_beat       (),
      .ctx_ld_data       (),
      .ctx_chk_valid     (ctx_chk_valid),
      .ctx_chk_bank      (),
      .ctx_chk_index     (),
      .ctx_chk_present   (),
      .ctx_chk_first     (),
      .time_verdict_valid(time_verdict_valid),
      .time_verdict      (time_verdict),
      .ctx_ser_valid     (ctx_ser_valid),
      .ctx_ser_ready     (ctx_ser_ready),
      .ctx_ser_desc      (ctx_ser_desc),
      .ctx_ser_bank      (ctx_ser_bank),
      .norm_retire_valid (retire_valid[0]),
      .norm_retire_bank  (retire_bank[0]),
      .fir_retire_valid  (retire_valid[1]),
      .fir_retire_bank   (retire_bank[1]),
      .peak_retire_valid (retire_valid[2]),
      .peak_retire_bank  (retire_bank[2]),
      .time_retire_valid (retire_valid[3]),
      .time_retire_bank  (retire_bank[3]),
      .ctx_wb_valid      (),
      .ctx_wb_bank       (),
      .ctx_wb_beat       (),
      .norm_wb_data      (norm_wb_data),
      .fir_wb_data       (fir_wb_data),
      .peak_wb_data      (peak_wb_data),
      .time_wb_data      (time_wb_data),
      .ctx_cnt_axi_err   (),
      .ctx_cnt_absent    (),
      .ctx_idle          ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  wire ar_take = m_axi_ctx_arvalid && m_axi_ctx_arready;
  wire r_take = m_axi_ctx_rvalid && m_axi_ctx_rready;
  wire aw_take = m_axi_ctx_awvalid && m_axi_ctx_awready;
  wire w_last_take = m_axi_ctx_wvalid && m_axi_ctx_wready && m_axi_ctx_wlast;
  wire b_take = m_axi_ctx_bvalid && m_axi_ctx_bready;
  wire ser_take = ctx_ser_valid && ctx_ser_ready;
  wire ar_series = m_axi_ctx_araddr[10];
  wire aw_series = m_axi_ctx_awaddr[10];
  wire ser_series = ctx_ser_desc[MFB_DESC_TRIAL_LSB];

  // Memory: read data only for an accepted read, RLAST on the last beat, B after address and data
  logic [1:0] reads_open;
  logic [1:0] read_beat;
  logic [2:0] aw_open;
  logic [2:0] w_done;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= '0;
      read_beat  <= '0;
      aw_open    <= '0;
      w_done     <= '0;
    end else begin
      reads_open <= reads_open + ar_take - (r_take && m_axi_ctx_rlast);
      if (r_take) read_beat <= m_axi_ctx_rlast ? 2'd0 : read_beat + 1'b1;
      aw_open <= aw_open + aw_take - b_take;
      w_done  <= w_done + w_last_take - b_take;
    end
  end

  always_comb begin
    assume (!m_axi_ctx_rvalid || reads_open != 0);
    assume (m_axi_ctx_rlast == (read_beat == RECORD_BEATS - 1));
    assume (!m_axi_ctx_bvalid || (aw_open != 0 && w_done != 0));
  end

  // Each series' place in its fetch, run and writeback, seen at the ports
  logic [1:0] phase[2];
  logic b_fifo[4];
  logic [2:0] b_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase[0] <= IDLE;
      phase[1] <= IDLE;
      b_count  <= '0;
    end else begin
      if (ar_take) phase[ar_series] <= FETCHED;
      if (ser_take) phase[ser_series] <= RUNNING;
      if (aw_take) phase[aw_series] <= UNANSWERED;
      if (b_take) phase[b_fifo[0]] <= IDLE;
      if (b_take) begin
        b_fifo[0] <= b_fifo[1];
        b_fifo[1] <= b_fifo[2];
        b_fifo[2] <= b_fifo[3];
      end
      if (aw_take) b_fifo[b_count-b_take] <= aw_series;
      b_count <= b_count + aw_take - b_take;
    end
  end

  // A read only for a series with nothing in flight
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      assert (!ar_take || phase[ar_series] == IDLE);
      assert (!ser_take || phase[ser_series] == FETCHED);
      assert (!aw_take || phase[aw_series] == RUNNING);
      assert (b_count <= 3'd2);
    end
  end

endmodule
