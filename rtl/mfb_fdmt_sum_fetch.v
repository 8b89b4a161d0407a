// Window fetches of the second stage. A walker goes over the block set's trials ahead of the adder,
// one sub-band every two clocks, and whenever a sub-band's row changes it takes that sub-band's
// other cache buffer, as soon as the adder has let go of it, and fetches the row's window into it in
// bursts of up to 16 beats that stay inside a 256-byte line. A buffer is only fetched into once it is
// free, so R is never stalled. When a window's last beat is in, the ring guard compares the beam's
// newest admitted index with the window start plus the ring length, and a window that may have
// been overwritten is marked, as is one with a read error. Every R beat is registered before it
// is written into the cache, so no macro pin hangs off a port.
module mfb_fdmt_sum_fetch #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_base,
    regs_trials,
    set_go,
    set_beam,
    set_start,
    fetch_stop,
    beam_newest,
    ahead_subband,
    ahead_row_ratio,
    ahead_offset_ratio,
    ahead_rows,
    ahead_base,
    ahead_last_offset,
    buf_release,
    buf_clear,
    buf_done,
    buf_error,
    buf_overtaken,
    buf_zero,
    buf_start,
    buf_beats,
    cache_we,
    cache_addr,
    cache_wdata,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    fetch_idle,
    fetch_idle_next,
    fetch_cnt_rerr
);

  `include "mfb_fdmt_defs.vh"

  localparam S = FDMT_SUBBANDS;
  localparam SW = FDMT_SUBBAND_W;
  localparam BUFS = 2 * S;
  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam QW = FDMT_Q16_W;
  localparam NW = FDMT_NROWS_W;
  localparam CW = FDMT_CACHE_W;
  localparam AW = $clog2(FDMT_CACHE_BEATS);
  localparam TW = FDMT_BLOCK_W;
  localparam OFFSET_W = FDMT_TRIAL_W + 1;
  localparam POSW = ((TW > OFFSET_W) ? TW : OFFSET_W) + 1;
  localparam WBW = POSW - 3;
  localparam POS_W = FDMT_RING_W - 3;
  localparam ROW_ADDR_W = $clog2(FDMT_BEAMS * FDMT_ROWS_K);
  localparam ROW_SUM_W = 16;
  localparam OFFSET_ADDR_W = ROW_ADDR_W + FDMT_ROW_SHIFT;
  localparam PRODUCT_W = FDMT_ACTIVE_TRIALS_W + QW;
  localparam BASE_W = 16;
  localparam TRACK_DEPTH = 16;
  localparam TRACK_W = 4;
  localparam [TRACK_W:0] TRACK_FULL = TRACK_DEPTH;
  localparam [ROW_SUM_W-1:0] ROWS_CAP = FDMT_ROWS_K;
  localparam [PRODUCT_W-1:0] HALF = FDMT_Q16_HALF;
  localparam [CW-1:0] CACHE_BEATS = FDMT_CACHE_BEATS;
  localparam [WBW:0] CACHE_LIMIT = FDMT_CACHE_BEATS;
  localparam LW = (CW > 5) ? CW : 5;
  localparam [IW-1:0] RING = FDMT_RING;
  localparam [POSW-1:0] BLOCK_LAST = FDMT_BLOCK - 1;
  localparam [ROW_ADDR_W-1:0] BEAM_ROWS = FDMT_ROWS_K[ROW_ADDR_W-1:0];
  localparam integer LAST_SUBBAND_ID = S - 1;
  localparam [SW-1:0] LAST_SUBBAND = LAST_SUBBAND_ID[SW-1:0];

  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_LOAD = 2'd1;
  localparam [1:0] BUF_DONE = 2'd2;

  localparam [2:0] WALK_IDLE = 3'd0;
  localparam [2:0] WALK_LOAD = 3'd1;
  localparam [2:0] WALK_CALC = 3'd2;
  localparam [2:0] WALK_DECIDE = 3'd3;
  localparam [2:0] WALK_END = 3'd4;
  localparam [2:0] WALK_CHECK = 3'd5;

  input wire clk;
  input wire rst_n;

  // The base is 4 KB aligned
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] regs_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FDMT_ACTIVE_TRIALS_W-1:0] regs_trials;

  input wire set_go;
  input wire [BW-1:0] set_beam;
  input wire [IW-1:0] set_start;
  input wire fetch_stop;
  input wire [FDMT_BEAMS*IW-1:0] beam_newest;

  output wire [SW-1:0] ahead_subband;
  input wire [QW-1:0] ahead_row_ratio;
  input wire [QW-1:0] ahead_offset_ratio;
  input wire [NW-1:0] ahead_rows;
  input wire [BASE_W-1:0] ahead_base;
  input wire [OFFSET_W-1:0] ahead_last_offset;

  input wire [BUFS-1:0] buf_release;
  input wire buf_clear;
  output wire [BUFS-1:0] buf_done;
  output wire [BUFS-1:0] buf_error;
  output wire [BUFS-1:0] buf_overtaken;
  output wire [BUFS-1:0] buf_zero;
  output wire [BUFS*WBW-1:0] buf_start;
  output wire [BUFS*CW-1:0] buf_beats;

  output wire [BUFS-1:0] cache_we;
  output wire [AW-1:0] cache_addr;
  output wire [FDMT_AXI_DATA_W-1:0] cache_wdata;

  output wire [AXI_ID_W-1:0] m_axi_arid;
  output reg [FDMT_AXI_ADDR_W-1:0] m_axi_araddr;
  output reg [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  // One ID is used, and only bit 1 of the response tells an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_axi_rid;
  input wire [1:0] m_axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [FDMT_AXI_DATA_W-1:0] m_axi_rdata;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  output wire fetch_idle;
  output wire fetch_idle_next;
  output reg fetch_cnt_rerr;

  // Ports open two edges after reset
  reg [1:0] open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 2'b00;
    end else begin
      open_q <= {open_q[0], 1'b1};
    end
  end

  // Block set
  reg [BW-1:0] beam;
  reg [IW-1:0] block_start;
  reg [IW-1:0] newest;

  always @(posedge clk) begin
    if (set_go) begin
      beam <= set_beam;
      block_start <= set_start;
    end
    newest <= beam_newest[beam*IW+:IW];
  end

  // ------------------------------------------------------------------
  // Buffers
  // ------------------------------------------------------------------

  reg [1:0] state[0:BUFS-1];
  reg [BUFS-1:0] error;
  reg [BUFS-1:0] overtaken;
  reg [BUFS-1:0] zero;
  reg [WBW-1:0] start[0:BUFS-1];
  reg [CW-1:0] beats[0:BUFS-1];

  wire alloc_go;
  wire [SW:0] alloc_buf;
  wire alloc_zero;
  wire [WBW-1:0] alloc_start;
  wire [CW-1:0] alloc_beats;
  wire r_go;
  wire [SW:0] r_buf;
  reg beat_last;
  reg beat_error;
  wire guard_go;
  wire [SW:0] guard_buf;
  wire guard_over;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin : g_buf
      localparam [SW:0] BUF_ID = buffer;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state[buffer] <= BUF_FREE;
          error[buffer] <= 1'b0;
          overtaken[buffer] <= 1'b0;
          zero[buffer] <= 1'b0;
          start[buffer] <= {WBW{1'b0}};
          beats[buffer] <= {CW{1'b0}};
        end else if (buf_clear) begin
          state[buffer] <= BUF_FREE;
        end else begin
          if (alloc_go && alloc_buf == BUF_ID) begin
            state[buffer] <= alloc_zero ? BUF_DONE : BUF_LOAD;
            error[buffer] <= 1'b0;
            overtaken[buffer] <= 1'b0;
            zero[buffer] <= alloc_zero;
            start[buffer] <= alloc_start;
            beats[buffer] <= alloc_beats;
          end else if (buf_release[buffer]) begin
            state[buffer] <= BUF_FREE;
          end
          if (r_go && r_buf == BUF_ID && beat_error) begin
            error[buffer] <= 1'b1;
          end
          if (guard_go && guard_buf == BUF_ID) begin
            state[buffer] <= BUF_DONE;
            overtaken[buffer] <= guard_over;
          end
        end
      end

      assign buf_done[buffer] = state[buffer] == BUF_DONE;
      assign buf_start[buffer*WBW+:WBW] = start[buffer];
      assign buf_beats[buffer*CW+:CW] = beats[buffer];
    end
  endgenerate

  assign buf_error = error;
  assign buf_overtaken = overtaken;
  assign buf_zero = zero;

  // ------------------------------------------------------------------
  // Walker
  // ------------------------------------------------------------------

  reg [2:0] walk;
  reg [FDMT_ACTIVE_TRIALS_W-1:0] trial;
  reg [SW-1:0] subband;
  reg [NW-1:0] last_row[0:S-1];
  reg [S-1:0] next_buf;
  // Rows and offsets keep the integer part of their products, below the trial count
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] row_product;
  reg [PRODUCT_W-1:0] offset_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NW-1:0] rows;
  reg [BASE_W-1:0] row_base;
  reg [OFFSET_W-1:0] last_offset;
  reg [QW-1:0] row_ratio;
  reg [QW-1:0] offset_ratio;

  assign ahead_subband = subband;

  // Row and window of the sub-band at this trial
  wire [NW-1:0] row = row_product[16+:NW];
  wire [OFFSET_W-4:0] offset_beat = offset_product[19+:OFFSET_W-3];
  // The row's tests are registered in their own walker state, to keep the products' compares off
  // the enables of every buffer's state
  reg row_new;
  reg row_inside;
  wire [ROW_SUM_W-1:0] row_in_beam = row_base + {{(ROW_SUM_W - NW) {1'b0}}, row};

  wire [WBW-1:0] window_first = {{(WBW - OFFSET_W + 3) {1'b0}}, offset_beat};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POSW-1:0] window_end = BLOCK_LAST + {{(POSW - OFFSET_W) {1'b0}}, last_offset};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WBW-1:0] window_cut = window_end[POSW-1:3];
  wire [WBW-1:0] window_span = window_cut - window_first + 1'b1;
  wire window_short = {1'b0, window_span} < CACHE_LIMIT;
  wire [CW-1:0] window_beats = window_short ? window_span[CW-1:0] : CACHE_BEATS;
  wire [SW:0] walk_buf = {subband, next_buf[subband]};

  // Row within the stored rows of every beam, and the window's first beat in its ring
  wire [ROW_ADDR_W-1:0] row_address = beam * BEAM_ROWS + row_in_beam[ROW_ADDR_W-1:0];
  // The carry out of the ring position is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W+WBW-1:0] window_pos_sum = {{WBW{1'b0}}, block_start[FDMT_RING_W-1:3]} +
      {{POS_W{1'b0}}, window_first};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [POS_W-1:0] window_pos = window_pos_sum[POS_W-1:0];

  wire ar_busy;
  wire buf_free = state[walk_buf] == BUF_FREE;
  wire walk_last = (subband == LAST_SUBBAND) && (trial + 1'b1 == regs_trials);
  wire decide_wait = row_new && (!buf_free || (row_inside && ar_busy));
  wire walk_step = (walk == WALK_DECIDE) && !decide_wait;

  assign alloc_go = (walk == WALK_DECIDE) && row_new && !decide_wait && !fetch_stop;
  assign alloc_buf = walk_buf;
  assign alloc_zero = !row_inside;
  assign alloc_start = window_first;
  assign alloc_beats = window_beats;
  wire window_go = alloc_go && row_inside;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk <= WALK_IDLE;
      trial <= {FDMT_ACTIVE_TRIALS_W{1'b0}};
      subband <= {SW{1'b0}};
      next_buf <= {S{1'b0}};
    end else if (set_go) begin
      walk <= WALK_LOAD;
      trial <= {FDMT_ACTIVE_TRIALS_W{1'b0}};
      subband <= {SW{1'b0}};
      next_buf <= {S{1'b0}};
    end else if (fetch_stop && walk != WALK_IDLE) begin
      walk <= WALK_END;
    end else begin
      case (walk)
        WALK_LOAD: walk <= WALK_CALC;
        WALK_CALC: walk <= WALK_CHECK;
        WALK_CHECK: walk <= WALK_DECIDE;
        WALK_DECIDE: begin
          if (walk_step) begin
            walk <= walk_last ? WALK_END : WALK_LOAD;
            if (subband == LAST_SUBBAND) begin
              subband <= {SW{1'b0}};
              trial   <= trial + 1'b1;
            end else begin
              subband <= subband + 1'b1;
            end
          end
          if (alloc_go) begin
            next_buf[subband] <= !next_buf[subband];
          end
        end
        WALK_END: begin
          if (buf_clear) begin
            walk <= WALK_IDLE;
          end
        end
        default: walk <= WALK_IDLE;
      endcase
    end
  end

  // The sub-band's plan entries are registered a clock before the products, to keep the plan
  // table's read out of the multiply's clock
  always @(posedge clk) begin
    if (walk == WALK_LOAD) begin
      row_ratio <= ahead_row_ratio;
      offset_ratio <= ahead_offset_ratio;
      rows <= ahead_rows;
      row_base <= ahead_base;
      last_offset <= ahead_last_offset;
    end
    if (walk == WALK_CALC) begin
      row_product <= trial * row_ratio + HALF;
      offset_product <= trial * offset_ratio + HALF;
    end
    if (walk == WALK_CHECK) begin
      row_new <= (trial == {FDMT_ACTIVE_TRIALS_W{1'b0}}) || (row != last_row[subband]);
      row_inside <= (row < rows) && (row_in_beam < ROWS_CAP);
    end
    if (alloc_go) begin
      last_row[subband] <= row;
    end
  end

  // ------------------------------------------------------------------
  // Read bursts
  // ------------------------------------------------------------------

  reg ar_active;
  reg [ROW_ADDR_W-1:0] ar_row;
  reg [POS_W-1:0] ar_pos;
  reg [CW-1:0] ar_left;
  reg [AW-1:0] ar_cache;
  reg [SW:0] ar_buf;

  reg [SW:0] track_buf[0:TRACK_DEPTH-1];
  reg [AW-1:0] track_cache[0:TRACK_DEPTH-1];
  reg track_last[0:TRACK_DEPTH-1];
  reg [TRACK_W-1:0] track_wr;
  reg [TRACK_W-1:0] track_rd;
  reg [TRACK_W:0] track_count;

  assign ar_busy = ar_active;

  // A burst ends at the next 16-beat line, which the ring end and every 4 KB page also end on
  wire [4:0] line_left = 5'd16 - {1'b0, ar_pos[3:0]};
  wire [LW-1:0] left_wide;
  wire [LW-1:0] line_wide;
  wire [LW-1:0] burst_wide;
  wire [POS_W-1:0] burst_step;
  wire burst_short = line_wide > left_wide;
  wire [4:0] burst_beats = burst_short ? left_wide[4:0] : line_left;

  generate
    if (LW > CW) begin : g_left_pad
      assign left_wide = {{(LW - CW) {1'b0}}, ar_left};
    end else begin : g_left
      assign left_wide = ar_left;
    end
    if (LW > 5) begin : g_line_pad
      assign line_wide  = {{(LW - 5) {1'b0}}, line_left};
      assign burst_wide = {{(LW - 5) {1'b0}}, burst_beats};
    end else begin : g_line
      assign line_wide  = line_left;
      assign burst_wide = burst_beats;
    end
    if (POS_W > 5) begin : g_step_pad
      assign burst_step = {{(POS_W - 5) {1'b0}}, burst_beats};
    end else begin : g_step
      assign burst_step = burst_beats[POS_W-1:0];
    end
  endgenerate
  wire ar_free = !m_axi_arvalid || m_axi_arready;
  wire track_room = track_count != TRACK_FULL;
  wire burst_go = ar_active && ar_free && track_room && !fetch_stop;
  wire burst_last = burst_wide == left_wide;
  wire [OFFSET_ADDR_W-1:0] burst_offset = {ar_row, ar_pos, 4'd0};

  // The base is 4 KB aligned, so only the bits above 12 carry. Its bits above the offset are
  // kept with and without that carry, so that the address needs no carry across all 52 bits.
  // We take the base into a register of its own before the increment, because the clock skew of
  // the cache macros puts a hold delay on this input that leaves no room for the adder. The base
  // changes only while idle, and a block set's first burst comes at least four clocks after its
  // start, so the extra clock is never seen.
  localparam CARRY_W = OFFSET_ADDR_W - 12;
  reg [63-12:0] base_held;
  reg [63-12-CARRY_W:0] base_upper;
  reg [63-12-CARRY_W:0] base_upper_plus;

  always @(posedge clk) begin
    base_held <= regs_base[63:12];
    base_upper <= base_held[63-12:CARRY_W];
    base_upper_plus <= base_held[63-12:CARRY_W] + 1'b1;
  end

  wire [CARRY_W:0] burst_lower = {1'b0, base_held[CARRY_W-1:0]} +
      {1'b0, burst_offset[OFFSET_ADDR_W-1:12]};
  wire [FDMT_AXI_ADDR_W-1:0] burst_address = {
    burst_lower[CARRY_W] ? base_upper_plus : base_upper,
    burst_lower[CARRY_W-1:0],
    burst_offset[11:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_active <= 1'b0;
      ar_row <= {ROW_ADDR_W{1'b0}};
      ar_pos <= {POS_W{1'b0}};
      ar_left <= {CW{1'b0}};
      ar_cache <= {AW{1'b0}};
      ar_buf <= {(SW + 1) {1'b0}};
      m_axi_arvalid <= 1'b0;
      m_axi_araddr <= {FDMT_AXI_ADDR_W{1'b0}};
      m_axi_arlen <= 8'd0;
    end else begin
      if (window_go) begin
        ar_active <= 1'b1;
        ar_row <= row_address;
        ar_pos <= window_pos;
        ar_left <= window_beats;
        ar_cache <= {AW{1'b0}};
        ar_buf <= walk_buf;
      end else if (fetch_stop) begin
        ar_active <= 1'b0;
      end else if (burst_go) begin
        ar_active <= !burst_last;
        ar_pos <= ar_pos + burst_step;
        ar_left <= ar_left - burst_wide[CW-1:0];
        ar_cache <= ar_cache + burst_wide[AW-1:0];
      end
      if (burst_go) begin
        m_axi_arvalid <= 1'b1;
        m_axi_araddr  <= burst_address;
        m_axi_arlen   <= {3'd0, burst_beats - 1'b1};
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
    end
  end

  assign m_axi_arid = {AXI_ID_W{1'b0}};
  assign m_axi_arsize = FDMT_AXI_SIZE_16;
  assign m_axi_arburst = FDMT_AXI_BURST_INCR;

  // Bursts in flight, in order
  reg [AW-1:0] r_offset;
  wire track_pop = r_go && beat_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_wr <= {TRACK_W{1'b0}};
      track_rd <= {TRACK_W{1'b0}};
      track_count <= {(TRACK_W + 1) {1'b0}};
      r_offset <= {AW{1'b0}};
    end else begin
      if (burst_go) begin
        track_wr <= track_wr + 1'b1;
      end
      if (track_pop) begin
        track_rd <= track_rd + 1'b1;
      end
      track_count <= track_count + {{TRACK_W{1'b0}}, burst_go} - {{TRACK_W{1'b0}}, track_pop};
      if (track_pop) begin
        r_offset <= {AW{1'b0}};
      end else if (r_go) begin
        r_offset <= r_offset + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (burst_go) begin
      track_buf[track_wr]   <= ar_buf;
      track_cache[track_wr] <= ar_cache;
      track_last[track_wr]  <= burst_last;
    end
  end

  // R beat register. The cache takes the beat a clock after the port, and the burst tracking, the
  // error flags and the ring guard all run from this register, so a buffer is only done, and
  // only read, after its last beat is written.
  reg beat_valid;
  reg [FDMT_AXI_DATA_W-1:0] beat_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= m_axi_rvalid && m_axi_rready;
    end
  end

  always @(posedge clk) begin
    beat_last  <= m_axi_rlast;
    beat_error <= m_axi_rresp[1];
    beat_data  <= m_axi_rdata;
  end

  assign m_axi_rready = open_q[1];
  assign r_go = beat_valid;
  assign r_buf = track_buf[track_rd];

  genvar lane;
  generate
    for (lane = 0; lane < BUFS; lane = lane + 1) begin : g_we
      localparam [SW:0] LANE_ID = lane;
      assign cache_we[lane] = r_go && (r_buf == LANE_ID);
    end
  endgenerate
  assign cache_addr  = track_cache[track_rd] + r_offset;
  assign cache_wdata = beat_data;

  // Read errors count once per burst
  reg burst_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_error <= 1'b0;
      fetch_cnt_rerr <= 1'b0;
    end else begin
      if (track_pop) begin
        burst_error <= 1'b0;
      end else if (r_go && beat_error) begin
        burst_error <= 1'b1;
      end
      fetch_cnt_rerr <= track_pop && (burst_error || beat_error);
    end
  end

  // ------------------------------------------------------------------
  // Ring guard
  // ------------------------------------------------------------------

  // A window is whole when no admitted index reaches its first sample plus the ring length.
  // The newest index only rises within a run, so the test at the last beat covers the whole fetch.
  // The window start is read with the buffer, and the ring end is summed in two halves over the
  // two clocks after set_go, both well before the first fetch of the set ends, to keep the
  // buffer select and a 64-bit carry out of the limit's clock.
  reg guard_s1;
  reg [SW:0] guard_buf_s1;
  reg [WBW-1:0] guard_start_s1;
  reg [IW/2:0] ring_end_low;
  reg [IW-1:0] ring_end;
  reg guard_s2;
  reg [SW:0] guard_buf_s2;
  reg [IW-1:0] guard_limit_s2;
  reg guard_s3;
  reg [SW:0] guard_buf_s3;
  reg guard_over_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_s1 <= 1'b0;
      guard_s2 <= 1'b0;
      guard_s3 <= 1'b0;
    end else begin
      guard_s1 <= track_pop && track_last[track_rd];
      guard_s2 <= guard_s1;
      guard_s3 <= guard_s2;
    end
  end

  always @(posedge clk) begin
    guard_buf_s1   <= track_buf[track_rd];
    guard_start_s1 <= start[track_buf[track_rd]];
    ring_end_low   <= {1'b0, block_start[IW/2-1:0]} + RING[IW/2:0];
    ring_end       <= {block_start[IW-1:IW/2] + ring_end_low[IW/2], ring_end_low[IW/2-1:0]};
    guard_buf_s2   <= guard_buf_s1;
    guard_limit_s2 <= ring_end + {{(IW - WBW - 3) {1'b0}}, guard_start_s1, 3'd0};
    guard_buf_s3   <= guard_buf_s2;
    guard_over_s3  <= newest >= guard_limit_s2;
  end

  assign guard_go = guard_s3;
  assign guard_buf = guard_buf_s3;
  assign guard_over = guard_over_s3;

  assign fetch_idle = (walk == WALK_IDLE || walk == WALK_END) && !ar_active && !m_axi_arvalid &&
      (track_count == {(TRACK_W + 1) {1'b0}}) && !guard_s1 && !guard_s2 && !guard_s3;

  // Idle at the next clock, for the unit's registered idle output
  wire walk_rests_next = !set_go && ((fetch_stop && walk != WALK_IDLE) ||
      ((walk == WALK_DECIDE) ? (walk_step && walk_last) :
      (walk != WALK_LOAD && walk != WALK_CALC && walk != WALK_CHECK)));
  wire ar_active_next = window_go || (!fetch_stop && (burst_go ? !burst_last : ar_active));
  wire arvalid_next = burst_go || (m_axi_arvalid && !m_axi_arready);
  wire [TRACK_W:0] track_count_next = track_count + {{TRACK_W{1'b0}}, burst_go} -
      {{TRACK_W{1'b0}}, track_pop};

  assign fetch_idle_next = walk_rests_next && !ar_active_next && !arvalid_next &&
      (track_count_next == {(TRACK_W + 1) {1'b0}}) && !(track_pop && track_last[track_rd]) &&
      !guard_s1 && !guard_s2;

endmodule
