// Series context fetch and writeback
//
// Each header descriptor from the ingest becomes one 64-beat read of the series' record, which
// goes beat by beat onto the load bus into the next context bank of every unit. Once all four
// units have retired a bank we read it back through the writeback bus and send it as one 64-beat
// write. A fetch waits while its series sits in a bank that is not free or in a write that has
// not been answered on B, so a series that comes back quickly always reads its own writeback.
// The check word in the last beat is a CRC of the beats before it, run as they pass both ways.
module mfb_ctx #(
    parameter AXI_ID_W = 4,
    // Formal runs use shorter records, everything else keeps the 64 beats
    parameter RECORD_BEATS = 64
) (
    clk,
    rst_n,
    regs_ctx_base,
    regs_epoch,
    ingest_hdr_valid,
    ingest_hdr_ready,
    ingest_hdr_desc,
    ingest_hdr_first,
    m_axi_ctx_arid,
    m_axi_ctx_araddr,
    m_axi_ctx_arlen,
    m_axi_ctx_arsize,
    m_axi_ctx_arburst,
    m_axi_ctx_arvalid,
    m_axi_ctx_arready,
    m_axi_ctx_rid,
    m_axi_ctx_rdata,
    m_axi_ctx_rresp,
    m_axi_ctx_rlast,
    m_axi_ctx_rvalid,
    m_axi_ctx_rready,
    m_axi_ctx_awid,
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
    m_axi_ctx_bid,
    m_axi_ctx_bresp,
    m_axi_ctx_bvalid,
    m_axi_ctx_bready,
    ctx_ld_valid,
    ctx_ld_bank,
    ctx_ld_beat,
    ctx_ld_data,
    ctx_chk_valid,
    ctx_chk_bank,
    ctx_chk_index,
    ctx_chk_present,
    ctx_chk_first,
    time_verdict_valid,
    time_verdict,
    ctx_ser_valid,
    ctx_ser_ready,
    ctx_ser_desc,
    ctx_ser_bank,
    norm_retire_valid,
    norm_retire_bank,
    fir_retire_valid,
    fir_retire_bank,
    peak_retire_valid,
    peak_retire_bank,
    time_retire_valid,
    time_retire_bank,
    ctx_wb_valid,
    ctx_wb_bank,
    ctx_wb_beat,
    norm_wb_data,
    fir_wb_data,
    peak_wb_data,
    time_wb_data,
    ctx_cnt_axi_err,
    ctx_cnt_absent,
    ctx_idle
);

  `include "mfb_defs.vh"

  // Bank states
  localparam [2:0] BANK_FREE = 3'd0;
  localparam [2:0] BANK_LOADING = 3'd1;
  localparam [2:0] BANK_CHECKING = 3'd2;
  localparam [2:0] BANK_READY = 3'd3;
  localparam [2:0] BANK_RUNNING = 3'd4;
  localparam [2:0] BANK_QUEUED = 3'd5;
  localparam [2:0] BANK_WRITING = 3'd6;

  localparam UNITS = 4;
  localparam WRITES = 2;
  localparam WB_DEPTH = 4;
  localparam WB_PTR_W = 2;
  localparam WB_COUNT_W = 3;
  localparam TRIAL_BITS = $clog2(MFB_TRIALS);
  localparam SEQ_W = 16;
  localparam RECORD_SHIFT = 10;
  localparam integer LAST_INDEX = RECORD_BEATS - 1;
  localparam [MFB_CTX_BEAT_W-1:0] LAST_BEAT = LAST_INDEX[MFB_CTX_BEAT_W-1:0];
  localparam [7:0] BURST_LEN = LAST_INDEX[7:0];
  localparam [2:0] BURST_SIZE = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;

  input wire clk;
  input wire rst_n;
  input wire [63:0] regs_ctx_base;
  input wire [15:0] regs_epoch;

  input wire ingest_hdr_valid;
  output wire ingest_hdr_ready;
  input wire [MFB_DESC_W-1:0] ingest_hdr_desc;
  input wire ingest_hdr_first;

  output wire [AXI_ID_W-1:0] m_axi_ctx_arid;
  output reg [63:0] m_axi_ctx_araddr;
  output wire [7:0] m_axi_ctx_arlen;
  output wire [2:0] m_axi_ctx_arsize;
  output wire [1:0] m_axi_ctx_arburst;
  output reg m_axi_ctx_arvalid;
  input wire m_axi_ctx_arready;
  input wire [AXI_ID_W-1:0] m_axi_ctx_rid;
  input wire [127:0] m_axi_ctx_rdata;
  input wire [1:0] m_axi_ctx_rresp;
  input wire m_axi_ctx_rlast;
  input wire m_axi_ctx_rvalid;
  output wire m_axi_ctx_rready;
  output wire [AXI_ID_W-1:0] m_axi_ctx_awid;
  output reg [63:0] m_axi_ctx_awaddr;
  output wire [7:0] m_axi_ctx_awlen;
  output wire [2:0] m_axi_ctx_awsize;
  output wire [1:0] m_axi_ctx_awburst;
  output reg m_axi_ctx_awvalid;
  input wire m_axi_ctx_awready;
  output wire [127:0] m_axi_ctx_wdata;
  output wire [15:0] m_axi_ctx_wstrb;
  output wire m_axi_ctx_wlast;
  output wire m_axi_ctx_wvalid;
  input wire m_axi_ctx_wready;
  input wire [AXI_ID_W-1:0] m_axi_ctx_bid;
  input wire [1:0] m_axi_ctx_bresp;
  input wire m_axi_ctx_bvalid;
  output wire m_axi_ctx_bready;

  output reg ctx_ld_valid;
  output reg ctx_ld_bank;
  output reg [MFB_CTX_BEAT_W-1:0] ctx_ld_beat;
  output reg [MFB_CTX_DATA_W-1:0] ctx_ld_data;

  output reg ctx_chk_valid;
  output reg ctx_chk_bank;
  output reg [63:0] ctx_chk_index;
  output reg ctx_chk_present;
  output reg ctx_chk_first;
  input wire time_verdict_valid;
  input wire [1:0] time_verdict;

  output wire ctx_ser_valid;
  input wire ctx_ser_ready;
  output wire [MFB_DESC_W-1:0] ctx_ser_desc;
  output wire ctx_ser_bank;

  input wire norm_retire_valid;
  input wire norm_retire_bank;
  input wire fir_retire_valid;
  input wire fir_retire_bank;
  input wire peak_retire_valid;
  input wire peak_retire_bank;
  input wire time_retire_valid;
  input wire time_retire_bank;

  output wire ctx_wb_valid;
  output wire ctx_wb_bank;
  output wire [MFB_CTX_BEAT_W-1:0] ctx_wb_beat;
  input wire [MFB_CTX_DATA_W-1:0] norm_wb_data;
  input wire [MFB_CTX_DATA_W-1:0] fir_wb_data;
  input wire [MFB_CTX_DATA_W-1:0] peak_wb_data;
  input wire [MFB_CTX_DATA_W-1:0] time_wb_data;

  output reg ctx_cnt_axi_err;
  output reg ctx_cnt_absent;
  output wire ctx_idle;

  // Out of reset one clock after rst_n rises
  reg ctx_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_run <= 1'b0;
    end else begin
      ctx_run <= 1'b1;
    end
  end

  // Bank table
  reg [2:0] bank_state[0:1];
  reg [UNITS-1:0] bank_retired[0:1];
  reg [MFB_SERIES_W-1:0] bank_series[0:1];
  reg [MFB_DESC_W-1:0] bank_desc[0:1];
  reg [1:0] bank_first;
  reg [1:0] bank_absent;
  reg [SEQ_W-1:0] bank_seq[0:1];
  reg [1:0] bank_verdict[0:1];
  reg [63:0] bank_addr[0:1];
  reg fetch_ptr;
  reg start_ptr;
  reg write_ptr;

  // Writes without a response, oldest first
  reg [WRITES-1:0] wr_valid;
  reg [MFB_SERIES_W-1:0] wr_series[0:WRITES-1];
  reg wr_head;
  reg wr_tail;

  // Header held for its fetch
  reg hdr_valid;
  reg hdr_checked;
  reg hdr_clear;
  reg [MFB_DESC_W-1:0] hdr_desc;
  reg hdr_first;
  reg [MFB_SERIES_W-1:0] hdr_series;
  reg [32:0] hdr_addr_lo;

  wire hdr_take = ingest_hdr_valid && ingest_hdr_ready;
  assign ingest_hdr_ready = ctx_run && !hdr_valid;

  wire [MFB_BEAM_W-1:0] in_beam = ingest_hdr_desc[MFB_DESC_BEAM_LSB+:MFB_BEAM_W];
  wire [MFB_TRIAL_W-1:0] in_trial = ingest_hdr_desc[MFB_DESC_TRIAL_LSB+:MFB_TRIAL_W];
  wire [MFB_SERIES_W-1:0] in_series =
      ({{(MFB_SERIES_W - MFB_BEAM_W) {1'b0}}, in_beam} << TRIAL_BITS)
      | {{(MFB_SERIES_W - MFB_TRIAL_W) {1'b0}}, in_trial};

  // Read-after-write check against every bank in use and every unanswered write
  wire [1:0] bank_hit;
  wire [WRITES-1:0] wr_hit;

  genvar gi;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_bank_hit
      assign bank_hit[gi] = (bank_state[gi] != BANK_FREE) && (bank_series[gi] == hdr_series);
    end
    for (gi = 0; gi < WRITES; gi = gi + 1) begin : g_wr_hit
      assign wr_hit[gi] = wr_valid[gi] && (wr_series[gi] == hdr_series);
    end
  endgenerate

  wire fetch_go = hdr_valid && hdr_checked && hdr_clear && !m_axi_ctx_arvalid
                  && (bank_state[fetch_ptr] == BANK_FREE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_valid   <= 1'b0;
      hdr_checked <= 1'b0;
      hdr_clear   <= 1'b0;
    end else if (hdr_take) begin
      hdr_valid   <= 1'b1;
      hdr_checked <= 1'b0;
      hdr_clear   <= 1'b0;
    end else if (fetch_go) begin
      hdr_valid   <= 1'b0;
      hdr_checked <= 1'b0;
      hdr_clear   <= 1'b0;
    end else if (hdr_valid) begin
      // A hit can only clear while we wait, because only this fetch adds entries.
      hdr_checked <= 1'b1;
      hdr_clear   <= !(|bank_hit) && !(|wr_hit);
    end
  end

  always @(posedge clk) begin
    if (hdr_take) begin
      hdr_desc   <= ingest_hdr_desc;
      hdr_first  <= ingest_hdr_first;
      hdr_series <= in_series;
    end
    hdr_addr_lo <= {1'b0, regs_ctx_base[31:0]} + {10'd0, hdr_series, {RECORD_SHIFT{1'b0}}};
  end

  // Read address
  assign m_axi_ctx_arid    = {AXI_ID_W{1'b0}};
  assign m_axi_ctx_arlen   = BURST_LEN;
  assign m_axi_ctx_arsize  = BURST_SIZE;
  assign m_axi_ctx_arburst = BURST_INCR;

  wire [63:0] fetch_addr = {regs_ctx_base[63:32] + {31'd0, hdr_addr_lo[32]}, hdr_addr_lo[31:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_ctx_arvalid <= 1'b0;
    end else if (fetch_go) begin
      m_axi_ctx_arvalid <= 1'b1;
    end else if (m_axi_ctx_arready) begin
      m_axi_ctx_arvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch_go) begin
      m_axi_ctx_araddr <= fetch_addr;
    end
  end

  // Read data onto the load bus, one bank per burst in fetch order
  reg load_ptr;
  reg [MFB_CTX_BEAT_W-1:0] read_beat;
  reg ld_err_s1;
  reg ld_rlast_ok_s1;

  assign m_axi_ctx_rready = ctx_run;
  wire read_take = m_axi_ctx_rvalid && m_axi_ctx_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ptr     <= 1'b0;
      read_beat    <= {MFB_CTX_BEAT_W{1'b0}};
      ctx_ld_valid <= 1'b0;
    end else begin
      ctx_ld_valid <= read_take;
      if (read_take) begin
        read_beat <= read_beat + 1'b1;
        if (read_beat == LAST_BEAT) begin
          read_beat <= {MFB_CTX_BEAT_W{1'b0}};
          load_ptr  <= !load_ptr;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_take) begin
      ctx_ld_bank    <= load_ptr;
      ctx_ld_beat    <= read_beat;
      ctx_ld_data    <= m_axi_ctx_rdata;
      ld_err_s1      <= m_axi_ctx_rresp[1];
      ld_rlast_ok_s1 <= (m_axi_ctx_rlast == (read_beat == LAST_BEAT));
    end
  end

  // Record frame checks on beats 0 and 63
  wire [MFB_SERIES_W-1:0] ld_series = bank_series[ctx_ld_bank];
  wire ld_first_beat = (ctx_ld_beat == MFB_CTX_HDR_BEAT);
  wire ld_last_beat = (ctx_ld_beat == LAST_BEAT);
  wire ld_magic_ok = (ctx_ld_data[MFB_CTX_MAGIC_LSB+:16] == MFB_CTX_MAGIC);
  wire ld_series_ok = (ctx_ld_data[MFB_CTX_SERIES_LSB+:16] == {{(16 - MFB_SERIES_W) {1'b0}}, ld_series});
  wire ld_epoch_ok = (ctx_ld_data[MFB_CTX_EPOCH_LSB+:16] == regs_epoch);
  wire [SEQ_W-1:0] ld_seq = ctx_ld_data[MFB_CTX_SEQ_LSB+:SEQ_W];
  wire [MFB_CTX_CHECK_W-1:0] ld_check = ctx_ld_data[MFB_CTX_CHECK_LSB+:MFB_CTX_CHECK_W];
  wire [MFB_CTX_CHECK_W-1:0] ld_crc;

  reg rec_bad;
  reg rec_err;
  reg [SEQ_W-1:0] rec_seq;

  wire beat_bad = ld_err_s1 || !ld_rlast_ok_s1 || ((ld_first_beat || ld_last_beat) && !(ld_magic_ok && ld_series_ok))
                  || (ld_first_beat && !ld_epoch_ok)
                  || (ld_last_beat && ((ld_seq != rec_seq) || (ld_check != ld_crc)));
  wire record_bad = (ld_first_beat ? 1'b0 : rec_bad) || beat_bad;
  wire record_err = (ld_first_beat ? 1'b0 : rec_err) || ld_err_s1;
  wire load_done = ctx_ld_valid && ld_last_beat;

  always @(posedge clk) begin
    if (ctx_ld_valid) begin
      rec_bad <= record_bad;
      rec_err <= record_err;
      if (ld_first_beat) begin
        rec_seq <= ld_seq;
      end
    end
  end

  // Verdict request, answered by the time unit two clocks later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_chk_valid  <= 1'b0;
      ctx_cnt_absent <= 1'b0;
    end else begin
      ctx_chk_valid  <= load_done;
      ctx_cnt_absent <= load_done && record_bad;
    end
  end

  always @(posedge clk) begin
    if (load_done) begin
      ctx_chk_bank    <= ctx_ld_bank;
      ctx_chk_index   <= bank_desc[ctx_ld_bank][MFB_DESC_INDEX_LSB+:MFB_INDEX_W];
      ctx_chk_present <= !record_bad;
      ctx_chk_first   <= bank_first[ctx_ld_bank];
    end
  end

  // Scheduler hand-off
  wire [MFB_DESC_W-1:0] start_desc = bank_desc[start_ptr];

  assign ctx_ser_valid = ctx_run && (bank_state[start_ptr] == BANK_READY);
  assign ctx_ser_bank = start_ptr;
  assign ctx_ser_desc = {
    start_desc[MFB_DESC_W-1:MFB_DESC_VERDICT_LSB+2],
    bank_verdict[start_ptr],
    start_desc[MFB_DESC_VERDICT_LSB-1:0]
  };

  wire ser_take = ctx_ser_valid && ctx_ser_ready;

  // Retire pulses per bank
  wire [UNITS-1:0] retire_valid = {
    time_retire_valid, peak_retire_valid, fir_retire_valid, norm_retire_valid
  };
  wire [UNITS-1:0] retire_bank = {
    time_retire_bank, peak_retire_bank, fir_retire_bank, norm_retire_bank
  };
  wire [UNITS-1:0] retire_to_bank0 = retire_valid & ~retire_bank;
  wire [UNITS-1:0] retire_to_bank1 = retire_valid & retire_bank;

  // Writeback start
  reg wb_busy;
  reg wb_bank;
  reg wb_req_active;
  reg [MFB_CTX_BEAT_W-1:0] wb_req_beat;

  wire wr_full = &wr_valid;
  wire wb_start = ctx_run && !wb_busy && !m_axi_ctx_awvalid && !wr_full
                  && (bank_state[write_ptr] == BANK_QUEUED);
  wire w_take = m_axi_ctx_wvalid && m_axi_ctx_wready;
  wire wb_done = w_take && m_axi_ctx_wlast;
  wire b_take = m_axi_ctx_bvalid && m_axi_ctx_bready;

  // Bank state machine
  integer bi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bi = 0; bi < 2; bi = bi + 1) begin
        bank_state[bi]   <= BANK_FREE;
        bank_retired[bi] <= {UNITS{1'b0}};
      end
      fetch_ptr <= 1'b0;
      start_ptr <= 1'b0;
      write_ptr <= 1'b0;
    end else begin
      if (fetch_go) begin
        bank_state[fetch_ptr] <= BANK_LOADING;
        fetch_ptr <= !fetch_ptr;
      end
      if (load_done) begin
        bank_state[ctx_ld_bank] <= BANK_CHECKING;
      end
      if (time_verdict_valid) begin
        bank_state[ctx_chk_bank] <= BANK_READY;
      end
      if (ser_take) begin
        bank_state[start_ptr] <= BANK_RUNNING;
        bank_retired[start_ptr] <= {UNITS{1'b0}};
        start_ptr <= !start_ptr;
      end
      if (bank_state[0] == BANK_RUNNING) begin
        bank_retired[0] <= bank_retired[0] | retire_to_bank0;
        if (&(bank_retired[0] | retire_to_bank0)) begin
          bank_state[0] <= BANK_QUEUED;
        end
      end
      if (bank_state[1] == BANK_RUNNING) begin
        bank_retired[1] <= bank_retired[1] | retire_to_bank1;
        if (&(bank_retired[1] | retire_to_bank1)) begin
          bank_state[1] <= BANK_QUEUED;
        end
      end
      if (wb_start) begin
        bank_state[write_ptr] <= BANK_WRITING;
        write_ptr <= !write_ptr;
      end
      if (wb_done) begin
        bank_state[wb_bank] <= BANK_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (fetch_go) begin
      bank_series[fetch_ptr] <= hdr_series;
      bank_desc[fetch_ptr]   <= hdr_desc;
      bank_first[fetch_ptr]  <= hdr_first;
      bank_addr[fetch_ptr]   <= fetch_addr;
    end
    if (load_done) begin
      bank_absent[ctx_ld_bank] <= record_bad;
      bank_seq[ctx_ld_bank]    <= rec_seq;
    end
    if (time_verdict_valid) begin
      bank_verdict[ctx_chk_bank] <= time_verdict;
    end
  end

  // Unanswered writes, pushed at writeback start and popped by B
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= {WRITES{1'b0}};
      wr_head  <= 1'b0;
      wr_tail  <= 1'b0;
    end else begin
      if (b_take && wr_valid[wr_head]) begin
        wr_valid[wr_head] <= 1'b0;
        wr_head <= !wr_head;
      end
      if (wb_start) begin
        wr_valid[wr_tail] <= 1'b1;
        wr_tail <= !wr_tail;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_start && !wr_tail) begin
      wr_series[0] <= bank_series[write_ptr];
    end
    if (wb_start && wr_tail) begin
      wr_series[1] <= bank_series[write_ptr];
    end
  end

  // Write address
  assign m_axi_ctx_awid    = {AXI_ID_W{1'b0}};
  assign m_axi_ctx_awlen   = BURST_LEN;
  assign m_axi_ctx_awsize  = BURST_SIZE;
  assign m_axi_ctx_awburst = BURST_INCR;
  assign m_axi_ctx_bready  = ctx_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_ctx_awvalid <= 1'b0;
    end else if (wb_start) begin
      m_axi_ctx_awvalid <= 1'b1;
    end else if (m_axi_ctx_awready) begin
      m_axi_ctx_awvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_start) begin
      m_axi_ctx_awaddr <= bank_addr[write_ptr];
    end
  end

  // Writeback reads, one clock from request to unit data
  reg [WB_COUNT_W-1:0] wb_count;
  reg wb_resp_valid;
  reg [MFB_CTX_BEAT_W-1:0] wb_resp_beat;
  wire [WB_COUNT_W-1:0] wb_room_used = wb_count + {{(WB_COUNT_W - 1) {1'b0}}, wb_resp_valid};

  assign ctx_wb_valid = wb_req_active && (wb_room_used < WB_DEPTH);
  assign ctx_wb_bank  = wb_bank;
  assign ctx_wb_beat  = wb_req_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_busy       <= 1'b0;
      wb_req_active <= 1'b0;
      wb_req_beat   <= {MFB_CTX_BEAT_W{1'b0}};
      wb_resp_valid <= 1'b0;
    end else begin
      wb_resp_valid <= ctx_wb_valid;
      if (wb_start) begin
        wb_busy       <= 1'b1;
        wb_req_active <= 1'b1;
        wb_req_beat   <= {MFB_CTX_BEAT_W{1'b0}};
      end else begin
        if (ctx_wb_valid) begin
          wb_req_beat <= wb_req_beat + 1'b1;
          if (wb_req_beat == LAST_BEAT) begin
            wb_req_active <= 1'b0;
          end
        end
        if (wb_done) begin
          wb_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wb_start) begin
      wb_bank <= write_ptr;
    end
    if (ctx_wb_valid) begin
      wb_resp_beat <= wb_req_beat;
    end
  end

  // Record frame words: previous sequence plus one, or 0 after an absent record
  wire [SEQ_W-1:0] wb_seq = bank_absent[wb_bank] ? {SEQ_W{1'b0}} : bank_seq[wb_bank] + 1'b1;
  wire [15:0] wb_series16 = {{(16 - MFB_SERIES_W) {1'b0}}, bank_series[wb_bank]};
  wire [127:0] wb_header_word = {MFB_CTX_MAGIC, 64'd0, wb_seq, regs_epoch, wb_series16};
  wire [MFB_CTX_CHECK_W-1:0] wb_crc;
  wire [127:0] wb_trailer_word = {MFB_CTX_MAGIC, 16'd0, wb_crc, 16'd0, wb_seq, 16'd0, wb_series16};
  wire wb_resp_last = (wb_resp_beat == LAST_BEAT);
  wire wb_resp_first = (wb_resp_beat == MFB_CTX_HDR_BEAT);
  wire [127:0] wb_own_word = wb_resp_first ? wb_header_word :
                             wb_resp_last ? wb_trailer_word : 128'd0;
  wire [127:0] wb_word = wb_own_word | norm_wb_data | fir_wb_data | peak_wb_data | time_wb_data;

  // Check words, from the beats as read and as written
  mfb_ctx_crc u_ld_crc (
      .clk      (clk),
      .crc_valid(ctx_ld_valid),
      .crc_first(ld_first_beat),
      .crc_data (ctx_ld_data),
      .crc_value(ld_crc)
  );

  mfb_ctx_crc u_wb_crc (
      .clk      (clk),
      .crc_valid(wb_resp_valid && !wb_resp_last),
      .crc_first(wb_resp_first),
      .crc_data (wb_word),
      .crc_value(wb_crc)
  );

  // W buffer in front of the write channel
  reg [MFB_CTX_DATA_W-1:0] wb_fifo_data[0:WB_DEPTH-1];
  reg [WB_DEPTH-1:0] wb_fifo_last;
  reg [WB_PTR_W-1:0] wb_rd_ptr;
  reg [WB_PTR_W-1:0] wb_wr_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_count  <= {WB_COUNT_W{1'b0}};
      wb_rd_ptr <= {WB_PTR_W{1'b0}};
      wb_wr_ptr <= {WB_PTR_W{1'b0}};
    end else begin
      wb_count <= wb_count + {{(WB_COUNT_W - 1) {1'b0}}, wb_resp_valid}
                  - {{(WB_COUNT_W - 1) {1'b0}}, w_take};
      if (wb_resp_valid) begin
        wb_wr_ptr <= wb_wr_ptr + 1'b1;
      end
      if (w_take) begin
        wb_rd_ptr <= wb_rd_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wb_resp_valid) begin
      wb_fifo_data[wb_wr_ptr] <= wb_word;
      wb_fifo_last[wb_wr_ptr] <= wb_resp_last;
    end
  end

  assign m_axi_ctx_wvalid = (wb_count != {WB_COUNT_W{1'b0}});
  assign m_axi_ctx_wdata  = wb_fifo_data[wb_rd_ptr];
  assign m_axi_ctx_wlast  = wb_fifo_last[wb_rd_ptr];
  assign m_axi_ctx_wstrb  = 16'hFFFF;

  // Error responses, one count per read burst or write, spread over clocks when they meet
  reg [1:0] err_pending;
  wire read_err_event = load_done && record_err;
  wire write_err_event = b_take && m_axi_ctx_bresp[1];
  wire [1:0] err_total = err_pending + {1'b0, read_err_event} + {1'b0, write_err_event};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pending     <= 2'd0;
      ctx_cnt_axi_err <= 1'b0;
    end else begin
      ctx_cnt_axi_err <= (err_total != 2'd0);
      err_pending     <= (err_total != 2'd0) ? err_total - 2'd1 : 2'd0;
    end
  end

  // One ID each way, and only the error bit of a response matters
  wire unused_inputs = ^{m_axi_ctx_rid, m_axi_ctx_rresp[0], m_axi_ctx_bid, m_axi_ctx_bresp[0],
                         start_desc[MFB_DESC_VERDICT_LSB+:2]};

  assign ctx_idle = ctx_run && !hdr_valid && (bank_state[0] == BANK_FREE) && (bank_state[1] == BANK_FREE)
                    && !(|wr_valid) && !m_axi_ctx_awvalid && (err_pending == 2'd0);

endmodule
