// Context manager checks: AXI handshakes and bursts, bank use, read-after-write order, check words,
// write buffer
module mfb_ctx_checker #(
    parameter int WB_DEPTH = 4
) (
    clk,
    rst_n,
    ingest_hdr_ready,
    m_axi_ctx_araddr,
    m_axi_ctx_arlen,
    m_axi_ctx_arsize,
    m_axi_ctx_arburst,
    m_axi_ctx_arvalid,
    m_axi_ctx_arready,
    m_axi_ctx_rdata,
    m_axi_ctx_rlast,
    m_axi_ctx_rvalid,
    m_axi_ctx_rready,
    m_axi_ctx_awaddr,
    m_axi_ctx_awlen,
    m_axi_ctx_awsize,
    m_axi_ctx_awburst,
    m_axi_ctx_awvalid,
    m_axi_ctx_awready,
    m_axi_ctx_wdata,
    m_axi_ctx_wstrb,
    m_axi_ctx_wlast,
    m_axi_ctx_wvalid,
    m_axi_ctx_wready,
    m_axi_ctx_bvalid,
    m_axi_ctx_bready,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_chk_valid,
    ctx_chk_present,
    ctx_ser_valid,
    ctx_ser_ready,
    ctx_ser_desc,
    ctx_ser_bank,
    ctx_wb_valid,
    ctx_wb_bank,
    retire_valid,
    retire_bank,
    ctx_idle,
    bank_state0,
    bank_state1,
    bank_series0,
    bank_series1,
    wr_valid,
    wr_series0,
    wr_series1,
    hdr_series,
    fetch_go,
    wb_count,
    wb_resp_valid,
    wb_resp_last,
    wb_word
);

`include "mfb_defs.vh"

  localparam logic [2:0] BANK_FREE = 3'd0;
  localparam logic [2:0] BANK_LOADING = 3'd1;
  localparam logic [2:0] BANK_RUNNING = 3'd4;
  localparam logic [2:0] BANK_QUEUED = 3'd5;
  localparam logic [2:0] BANK_WRITING = 3'd6;
  localparam int LAST = MFB_CTX_BEATS - 1;
  localparam int SHADOW = 4;
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // CRC-32/MPEG-2 of one beat, a byte at a time in address order
  function automatic logic [31:0] crc_beat(logic [31:0] crc, logic [127:0] data);
    for (int lane = 0; lane < 16; lane++) begin
      crc = crc ^ {data[8*lane+:8], 24'd0};
      for (int step = 0; step < 8; step++) begin
        crc = crc[31] ? {crc[30:0], 1'b0} ^ CRC_POLY : {crc[30:0], 1'b0};
      end
    end
    return crc;
  endfunction

  input logic clk;
  input logic rst_n;
  input logic ingest_hdr_ready;
  input logic [63:0] m_axi_ctx_araddr;
  input logic [7:0] m_axi_ctx_arlen;
  input logic [2:0] m_axi_ctx_arsize;
  input logic [1:0] m_axi_ctx_arburst;
  input logic m_axi_ctx_arvalid;
  input logic m_axi_ctx_arready;
  input logic [127:0] m_axi_ctx_rdata;
  input logic m_axi_ctx_rlast;
  input logic m_axi_ctx_rvalid;
  input logic m_axi_ctx_rready;
  input logic [63:0] m_axi_ctx_awaddr;
  input logic [7:0] m_axi_ctx_awlen;
  input logic [2:0] m_axi_ctx_awsize;
  input logic [1:0] m_axi_ctx_awburst;
  input logic m_axi_ctx_awvalid;
  input logic m_axi_ctx_awready;
  input logic [127:0] m_axi_ctx_wdata;
  input logic [15:0] m_axi_ctx_wstrb;
  input logic m_axi_ctx_wlast;
  input logic m_axi_ctx_wvalid;
  input logic m_axi_ctx_wready;
  input logic m_axi_ctx_bvalid;
  input logic m_axi_ctx_bready;
  input logic ctx_ld_valid;
  input logic ctx_ld_bank;
  input logic ctx_chk_valid;
  input logic ctx_chk_present;
  input logic ctx_ser_valid;
  input logic ctx_ser_ready;
  input logic [MFB_DESC_W-1:0] ctx_ser_desc;
  input logic ctx_ser_bank;
  input logic ctx_wb_valid;
  input logic ctx_wb_bank;
  input logic [3:0] retire_valid;
  input logic [3:0] retire_bank;
  input logic ctx_idle;
  input logic [2:0] bank_state0;
  input logic [2:0] bank_state1;
  input logic [MFB_SERIES_W-1:0] bank_series0;
  input logic [MFB_SERIES_W-1:0] bank_series1;
  input logic [1:0] wr_valid;
  input logic [MFB_SERIES_W-1:0] wr_series0;
  input logic [MFB_SERIES_W-1:0] wr_series1;
  input logic [MFB_SERIES_W-1:0] hdr_series;
  input logic fetch_go;
  input logic [$clog2(WB_DEPTH):0] wb_count;
  input logic wb_resp_valid;
  input logic wb_resp_last;
  input logic [127:0] wb_word;

  // Sampled states of the banks named on each bus
  wire [2:0] ld_state = ctx_ld_bank ? bank_state1 : bank_state0;
  wire [2:0] wb_state = ctx_wb_bank ? bank_state1 : bank_state0;
  wire [2:0] retire_state[4];
  for (genvar unit = 0; unit < 4; unit++) begin : g_retire_state
    assign retire_state[unit] = retire_bank[unit] ? bank_state1 : bank_state0;
  end

  // Beats seen in the current read and write bursts
  int r_beats;
  int w_beats;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beats <= 0;
      w_beats <= 0;
    end else begin
      if (m_axi_ctx_rvalid && m_axi_ctx_rready) r_beats <= m_axi_ctx_rlast ? 0 : r_beats + 1;
      if (m_axi_ctx_wvalid && m_axi_ctx_wready) w_beats <= m_axi_ctx_wlast ? 0 : w_beats + 1;
    end
  end

  // CRC of the beats before the last of each read and write burst, and whether a read's check word matched
  wire r_take = m_axi_ctx_rvalid && m_axi_ctx_rready;
  wire w_take = m_axi_ctx_wvalid && m_axi_ctx_wready;
  wire r_last_take = r_take && r_beats == LAST;
  wire [31:0] r_check = m_axi_ctx_rdata[MFB_CTX_CHECK_LSB+:MFB_CTX_CHECK_W];
  wire [31:0] w_check = m_axi_ctx_wdata[MFB_CTX_CHECK_LSB+:MFB_CTX_CHECK_W];
  logic [31:0] r_crc;
  logic [31:0] w_crc;
  logic r_check_ok;
  always_ff @(posedge clk) begin
    if (r_take) r_crc <= crc_beat((r_beats == 0) ? CRC_INIT : r_crc, m_axi_ctx_rdata);
    if (r_last_take) r_check_ok <= (r_check == r_crc);
    if (w_take) w_crc <= crc_beat((w_beats == 0) ? CRC_INIT : w_crc, m_axi_ctx_wdata);
  end

  // Write buffer entries in push order, kept one deeper than the buffer so an overrun shows
  localparam int WB_SHADOW = WB_DEPTH + 1;
  logic [128:0] wb_shadow[WB_SHADOW];
  int wb_shadow_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_shadow_count <= 0;
    end else begin
      logic [128:0] entries[WB_SHADOW];
      int count;
      entries = wb_shadow;
      count   = wb_shadow_count;
      if (w_take && count > 0) begin
        for (int i = 0; i < WB_SHADOW - 1; i++) entries[i] = entries[i+1];
        count--;
      end
      if (wb_resp_valid && count < WB_SHADOW) begin
        entries[count] = {wb_resp_last, wb_word};
        count++;
      end
      wb_shadow       <= entries;
      wb_shadow_count <= count;
    end
  end

  // Write addresses sent and not yet answered, oldest first
  logic [63:0] shadow_addr[SHADOW];
  logic [SHADOW-1:0] shadow_live;
  int shadow_count;
  wire aw_take = m_axi_ctx_awvalid && m_axi_ctx_awready;
  wire b_take = m_axi_ctx_bvalid && m_axi_ctx_bready;
  wire ar_take = m_axi_ctx_arvalid && m_axi_ctx_arready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live  <= '0;
      shadow_count <= 0;
    end else begin
      logic [63:0] addr_next[SHADOW];
      logic [SHADOW-1:0] live_next;
      int count_next;
      addr_next  = shadow_addr;
      live_next  = shadow_live;
      count_next = shadow_count;
      if (b_take && count_next > 0) begin
        for (int i = 0; i < SHADOW - 1; i++) begin
          addr_next[i] = addr_next[i+1];
          live_next[i] = live_next[i+1];
        end
        live_next[SHADOW-1] = 1'b0;
        count_next--;
      end
      if (aw_take && count_next < SHADOW) begin
        addr_next[count_next] = m_axi_ctx_awaddr;
        live_next[count_next] = 1'b1;
        count_next++;
      end
      shadow_addr  <= addr_next;
      shadow_live  <= live_next;
      shadow_count <= count_next;
    end
  end

  logic ar_hits_write;
  always_comb begin
    ar_hits_write = 1'b0;
    for (int i = 0; i < SHADOW; i++) begin
      if (shadow_live[i] && (shadow_addr[i] == m_axi_ctx_araddr)) ar_hits_write = 1'b1;
    end
  end

  // Nothing requested or accepted in reset. The check waits for one edge with reset low, because
  // a two-state simulation can start at time 0 with reset already low and every flop random.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !m_axi_ctx_arvalid && !m_axi_ctx_awvalid &&
    !m_axi_ctx_wvalid && !m_axi_ctx_rready && !m_axi_ctx_bready && !ingest_hdr_ready &&
    !ctx_ser_valid && !ctx_ld_valid && !ctx_chk_valid && !ctx_wb_valid);

  // AXI handshakes held until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_arvalid && !m_axi_ctx_arready |=> m_axi_ctx_arvalid && $stable(m_axi_ctx_araddr));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_awvalid && !m_axi_ctx_awready |=> m_axi_ctx_awvalid && $stable(m_axi_ctx_awaddr));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_wvalid && !m_axi_ctx_wready |=> m_axi_ctx_wvalid && $stable(m_axi_ctx_wdata) &&
      $stable(m_axi_ctx_wlast));

  // Whole records, one 1 KB burst each
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_arvalid |-> m_axi_ctx_arlen == LAST && m_axi_ctx_arsize == 3'd4 &&
      m_axi_ctx_arburst == 2'b01 && m_axi_ctx_araddr[9:0] == '0);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_awvalid |-> m_axi_ctx_awlen == LAST && m_axi_ctx_awsize == 3'd4 &&
      m_axi_ctx_awburst == 2'b01 && m_axi_ctx_awaddr[9:0] == '0);

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_wvalid |-> m_axi_ctx_wlast == (w_beats == LAST) && m_axi_ctx_wstrb == '1);

  a_r_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_ctx_rvalid |-> m_axi_ctx_rlast == (r_beats == LAST));

  // Check words: every writeback carries the CRC of its beats, and a record whose check word
  // differs is never taken as present
  a_written_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_take && w_beats == LAST |-> w_check == w_crc);

  a_present_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_chk_valid && ctx_chk_present |-> r_check_ok);

  // Write buffer: within its depth, no push when full unless a beat leaves, no pop when empty,
  // the count follows pushes and pops, and beats leave in the order they came
  a_wbuf_depth : assert property (@(posedge clk) disable iff (!rst_n) wb_count <= WB_DEPTH);

  a_wbuf_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) wb_resp_valid |-> wb_count < WB_DEPTH || w_take);

  a_wbuf_pop_filled : assert property (@(posedge clk) disable iff (!rst_n) w_take |-> wb_count != 0);

  a_wbuf_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 wb_count == $past(wb_count) + $past(wb_resp_valid) - $past(w_take));

  a_wbuf_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_take |-> wb_shadow_count > 0 && {m_axi_ctx_wlast, m_axi_ctx_wdata} == wb_shadow[0]);

  // One verdict request per fetched record, two clocks after its last beat
  a_verdict_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) r_last_take |=> ##1 ctx_chk_valid);

  a_verdict_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_chk_valid |-> $past(r_last_take, 2));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> shadow_count > 0);

  // Read-after-write order at the port and at the fetch decision
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !ar_hits_write);

  a_fetch_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_go |-> !(bank_state0 != BANK_FREE && bank_series0 == hdr_series) &&
      !(bank_state1 != BANK_FREE && bank_series1 == hdr_series) &&
      !(wr_valid[0] && wr_series0 == hdr_series) && !(wr_valid[1] && wr_series1 == hdr_series));

  // Bank use
  a_load_into_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_ld_valid |-> ld_state == BANK_LOADING);

  for (genvar unit = 0; unit < 4; unit++) begin : g_retire
    a_retire_running :
    assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid[unit] |-> retire_state[unit] == BANK_RUNNING);
  end

  a_writeback_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_wb_valid |-> wb_state == BANK_WRITING);

  a_ser_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_ser_valid && !ctx_ser_ready |=> ctx_ser_valid && $stable(ctx_ser_desc) &&
      $stable(ctx_ser_bank));

  a_idle_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_idle |-> bank_state0 == BANK_FREE && bank_state1 == BANK_FREE && wr_valid == '0);

  // Hazards reached
  c_wait_on_bank :
  cover property (@(posedge clk) disable iff (!rst_n)
    bank_state0 == BANK_LOADING && bank_series0 == hdr_series && !ingest_hdr_ready);
  c_wait_on_response :
  cover property (@(posedge clk) disable iff (!rst_n)
    wr_valid[0] && wr_series0 == hdr_series && bank_state0 == BANK_FREE && bank_state1 == BANK_FREE);
  c_check_mismatch : cover property (@(posedge clk) disable iff (!rst_n) ctx_chk_valid && !r_check_ok);
  c_two_writes : cover property (@(posedge clk) disable iff (!rst_n) wr_valid == 2'b11);
  c_wbuf_full : cover property (@(posedge clk) disable iff (!rst_n) wb_count == WB_DEPTH);
  c_both_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
    (bank_state0 == BANK_QUEUED || bank_state0 == BANK_WRITING) &&
      (bank_state1 == BANK_QUEUED || bank_state1 == BANK_RUNNING));

endmodule
