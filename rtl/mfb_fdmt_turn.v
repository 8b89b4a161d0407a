// Corner turn. Each beam's rows are gathered in a tile of eight spectra, one RAM per slot, so that a
// slot is written without a mask, and when a row's slot 7 arrives the other slots are read and the
// row goes out as one 16-byte beat. A restart or a disable flushes the open tile with WSTRB on the
// received slots only. Responses come back in order and complete whole tiles, which moves the beam's
// written-through index, and a restart marker queued behind the flushed tile tells the second stage
// when the old run is written and the new one begins.
module mfb_fdmt_turn #(
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    regs_enable,
    regs_base,
    in_idle,
    tree_idle,
    tree_row_valid,
    tree_row_ready,
    tree_row_value,
    tree_row_first,
    tree_row_last,
    tree_spec_beam,
    tree_spec_index,
    tree_spec_restart,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    turn_wt_valid,
    turn_wt_beam,
    turn_wt_index,
    turn_restart_valid,
    turn_restart_beam,
    turn_restart_index,
    turn_restart_lower,
    turn_lost_valid,
    turn_lost_beam,
    turn_lost_first,
    turn_lost_last,
    turn_cnt_werr,
    turn_idle
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam ROWS = FDMT_ROWS_K;
  // The tile RAMs span a power of two, so that no read of the wrapper's macro rows passes the end
  localparam TILE_ADDR_W = $clog2(FDMT_BEAMS * ROWS);
  localparam TILE_DEPTH = 1 << TILE_ADDR_W;
  localparam ROW_COUNT_W = FDMT_ROWS_K_W + 1;
  localparam OFFSET_W = TILE_ADDR_W + FDMT_ROW_SHIFT;
  localparam SLOTS = FDMT_TILE - 1;
  localparam BEAT_DEPTH = 8;
  localparam BEAT_W = 3;
  localparam ORDER_DEPTH = 256;
  localparam ORDER_W = 8;
  localparam ENTRY_DEPTH = 8;
  localparam ENTRY_W = 3;
  localparam [BEAT_W:0] BEAT_FULL = BEAT_DEPTH;
  localparam [ORDER_W:0] ORDER_FULL = ORDER_DEPTH;
  localparam [ENTRY_W:0] ENTRY_FULL = ENTRY_DEPTH;
  localparam [ROW_COUNT_W-1:0] ROW_LIMIT = ROWS[ROW_COUNT_W-1:0];
  localparam [TILE_ADDR_W-1:0] ROWS_SIZED = ROWS[TILE_ADDR_W-1:0];
  localparam integer LAST_BEAM_ID = FDMT_BEAMS - 1;
  localparam [BW-1:0] LAST_BEAM = LAST_BEAM_ID[BW-1:0];
  localparam TILE_POS_W = FDMT_RING_W - 3;

  localparam KIND_TILE = 1'b0;
  localparam KIND_MARK = 1'b1;

  input wire clk;
  input wire rst_n;

  input wire regs_enable;
  // The base is 4 KB aligned
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [63:0] regs_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire in_idle;
  input wire tree_idle;

  input wire tree_row_valid;
  output reg tree_row_ready;
  input wire [FDMT_ROW_W-1:0] tree_row_value;
  input wire tree_row_first;
  input wire tree_row_last;
  input wire [BW-1:0] tree_spec_beam;
  input wire [IW-1:0] tree_spec_index;
  input wire tree_spec_restart;

  output wire [AXI_ID_W-1:0] m_axi_awid;
  output reg [FDMT_AXI_ADDR_W-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output reg [FDMT_AXI_DATA_W-1:0] m_axi_wdata;
  output reg [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  // One ID is used, and only bit 1 of the response tells an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_bvalid;
  output reg m_axi_bready;

  output reg turn_wt_valid;
  output reg [BW-1:0] turn_wt_beam;
  output reg [IW-1:0] turn_wt_index;
  output reg turn_restart_valid;
  output reg [BW-1:0] turn_restart_beam;
  output reg [IW-1:0] turn_restart_index;
  output reg turn_restart_lower;
  output reg turn_lost_valid;
  output reg [BW-1:0] turn_lost_beam;
  output reg [IW-1:0] turn_lost_first;
  output reg [IW-1:0] turn_lost_last;
  output reg turn_cnt_werr;
  output reg turn_idle;

  // Highest received slot of a tile mask
  function [2:0] high_slot;
    input [7:0] mask;
    integer bit_index;
    begin
      high_slot = 3'd0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        if (mask[bit_index]) begin
          high_slot = bit_index[2:0];
        end
      end
    end
  endfunction

  function [TILE_ADDR_W-1:0] beam_base;
    input [BW-1:0] beam;
    begin
      beam_base = beam * ROWS_SIZED;
    end
  endfunction

  // Ports open two edges after reset
  reg [1:0] open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 2'b00;
    end else begin
      open_q <= {open_q[0], 1'b1};
    end
  end

  // Per-beam open tile: received slots, the tile's index above the slot, and the newest index
  reg [7:0] beam_mask[0:FDMT_BEAMS-1];
  reg [IW-4:0] beam_tile[0:FDMT_BEAMS-1];
  reg [IW-1:0] beam_newest[0:FDMT_BEAMS-1];
  reg [FDMT_BEAMS-1:0] beam_live;

  // Beat FIFOs for AW and W, pushed together
  reg [FDMT_AXI_ADDR_W-1:0] aw_addr[0:BEAT_DEPTH-1];
  reg aw_last[0:BEAT_DEPTH-1];
  reg [BEAT_W-1:0] aw_wr;
  reg [BEAT_W-1:0] aw_rd;
  reg [BEAT_W:0] aw_count;
  reg [FDMT_AXI_DATA_W-1:0] w_data[0:BEAT_DEPTH-1];
  reg [15:0] w_strb[0:BEAT_DEPTH-1];
  reg [BEAT_W-1:0] w_wr;
  reg [BEAT_W-1:0] w_rd;
  reg [BEAT_W:0] w_count;

  // Response order: one flag per issued beat, set on a tile's last beat
  reg order_last[0:ORDER_DEPTH-1];
  reg [ORDER_W-1:0] order_wr;
  reg [ORDER_W-1:0] order_rd;
  reg [ORDER_W:0] order_count;

  // Tiles and restart markers in issue order
  reg entry_kind[0:ENTRY_DEPTH-1];
  reg [BW-1:0] entry_beam[0:ENTRY_DEPTH-1];
  reg [IW-1:0] entry_first[0:ENTRY_DEPTH-1];
  reg [IW-1:0] entry_last[0:ENTRY_DEPTH-1];
  reg entry_lower[0:ENTRY_DEPTH-1];
  reg [ENTRY_W-1:0] entry_wr;
  reg [ENTRY_W-1:0] entry_rd;
  reg [ENTRY_W:0] entry_count;

  // Spectrum being received
  reg spec_open;
  reg [BW-1:0] spec_beam;
  reg [FDMT_RING_W-1:0] spec_index;
  reg [ROW_COUNT_W-1:0] spec_row;
  reg [TILE_ADDR_W-1:0] spec_addr;
  reg [7:0] spec_strb;
  reg [ROW_COUNT_W-1:0] spec_rows;

  // Flush engine
  reg flush_active;
  reg [BW-1:0] flush_beam;
  reg [ROW_COUNT_W-1:0] flush_row;
  reg [TILE_ADDR_W-1:0] flush_addr;
  reg [BW-1:0] idle_scan;

  // Beat stage: slot reads in flight
  reg beat_s1;
  reg [FDMT_ROW_W-1:0] beat_value_s1;
  reg [TILE_ADDR_W-1:0] beat_addr_s1;
  reg [TILE_POS_W-1:0] beat_tile_s1;
  reg [7:0] beat_strb_s1;
  reg beat_last_s1;
  reg beat_flush_s1;
  reg beat_s2;
  reg [FDMT_ROW_W-1:0] beat_value_s2;
  reg [TILE_ADDR_W-1:0] beat_addr_s2;
  reg [TILE_POS_W-1:0] beat_tile_s2;
  reg [7:0] beat_strb_s2;
  reg beat_last_s2;
  reg beat_flush_s2;

  // Row input registers
  // Rows from the tree are registered before any decision on them, because in the large build
  // the tree's queue read and the decisions together missed the clock at the timer. A spare
  // register keeps one row a clock flowing behind a registered ready.
  localparam ROW_ENTRY_W = FDMT_ROW_W + 3 + BW + IW;

  reg row_valid;
  reg row_spare_valid;
  reg [ROW_ENTRY_W-1:0] row_entry;
  reg [ROW_ENTRY_W-1:0] row_spare;
  wire row_go;
  wire [FDMT_ROW_W-1:0] row_value;
  wire row_first;
  wire row_last;
  wire [BW-1:0] row_spec_beam;
  wire [IW-1:0] row_spec_index;
  wire row_spec_restart;

  wire row_take = tree_row_valid && tree_row_ready;
  wire row_free = !row_valid || row_go;
  wire [ROW_ENTRY_W-1:0] tree_entry = {
    tree_row_value,
    tree_row_first,
    tree_row_last,
    tree_spec_beam,
    tree_spec_index,
    tree_spec_restart
  };
  assign {row_value, row_first, row_last, row_spec_beam, row_spec_index, row_spec_restart} = row_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      row_spare_valid <= 1'b0;
    end else if (row_free) begin
      row_valid <= row_spare_valid || row_take;
      row_spare_valid <= 1'b0;
    end else if (row_take) begin
      row_spare_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (row_free) begin
      row_entry <= row_spare_valid ? row_spare : tree_entry;
    end else if (row_take) begin
      row_spare <= tree_entry;
    end
  end

  // Row offered
  wire [BW-1:0] row_beam = row_first ? row_spec_beam : spec_beam;
  wire [FDMT_RING_W-1:0] row_index = row_first ? row_spec_index[FDMT_RING_W-1:0] : spec_index;
  wire [2:0] row_slot = row_index[2:0];
  wire [7:0] head_mask = beam_mask[row_spec_beam];
  wire head_other_tile = beam_tile[row_spec_beam] != row_spec_index[IW-1:3];
  wire head_flush = (head_mask != 8'd0) && (row_spec_restart || head_other_tile);
  wire head_mark = row_spec_restart || !beam_live[row_spec_beam];
  wire head_lower = beam_live[row_spec_beam] && (row_spec_index <= beam_newest[row_spec_beam]);
  wire row_is_beat = row_slot == 3'd7;
  wire [ROW_COUNT_W-1:0] row_number = row_first ? {ROW_COUNT_W{1'b0}} : spec_row + 1'b1;
  wire [TILE_ADDR_W-1:0] row_addr = row_first ? beam_base(row_spec_beam) : spec_addr + 1'b1;
  wire row_inside = row_number < ROW_LIMIT;

  // Room for one more beat, counting the two in the request and read stages
  wire [BEAT_W:0] beats_ahead = {{BEAT_W{1'b0}}, beat_s1} + {{BEAT_W{1'b0}}, beat_s2};
  wire beat_room = ({1'b0, aw_count} + {1'b0, beats_ahead} < {1'b0, BEAT_FULL}) &&
      ({1'b0, w_count} + {1'b0, beats_ahead} < {1'b0, BEAT_FULL});
  wire entry_room = entry_count < ENTRY_FULL - 1'b1;

  // A first row waits for the flush of its beam's tile and for room for its tile and marker
  wire row_can = open_q[1] && !flush_active && (!row_first || (!head_flush && entry_room)) &&
      (!row_is_beat || beat_room);
  assign row_go = row_valid && row_can;

  // Flush starts: a restart's first row, or every open tile once the block is disabled and drained
  wire flush_for_row = open_q[1] && !flush_active && row_valid && row_first && head_flush &&
      entry_room;
  wire idle_flush = open_q[1] && !flush_active && !regs_enable && in_idle && tree_idle &&
      !tree_row_valid && !row_valid && !spec_open && (beam_mask[idle_scan] != 8'd0) && entry_room;
  wire flush_start = flush_for_row || idle_flush;
  wire [BW-1:0] flush_start_beam = flush_for_row ? row_spec_beam : idle_scan;
  wire flush_go = flush_active && beat_room;
  wire flush_done = flush_go && (flush_row + 1'b1 == spec_rows);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_scan <= {BW{1'b0}};
    end else if (idle_scan == LAST_BEAM) begin
      idle_scan <= {BW{1'b0}};
    end else begin
      idle_scan <= idle_scan + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active <= 1'b0;
      flush_beam <= {BW{1'b0}};
      flush_row <= {ROW_COUNT_W{1'b0}};
      flush_addr <= {TILE_ADDR_W{1'b0}};
    end else if (flush_start) begin
      flush_active <= 1'b1;
      flush_beam <= flush_start_beam;
      flush_row <= {ROW_COUNT_W{1'b0}};
      flush_addr <= beam_base(flush_start_beam);
    end else if (flush_go) begin
      flush_active <= !flush_done;
      flush_row <= flush_row + 1'b1;
      flush_addr <= flush_addr + 1'b1;
    end
  end

  // Spectrum bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_open  <= 1'b0;
      spec_beam  <= {BW{1'b0}};
      spec_index <= {FDMT_RING_W{1'b0}};
      spec_row   <= {ROW_COUNT_W{1'b0}};
      spec_addr  <= {TILE_ADDR_W{1'b0}};
      spec_strb  <= 8'd0;
      spec_rows  <= {{(ROW_COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (row_go) begin
      spec_open <= !row_last;
      spec_row  <= row_number;
      spec_addr <= row_addr;
      if (row_first) begin
        spec_beam  <= row_spec_beam;
        spec_index <= row_spec_index[FDMT_RING_W-1:0];
        spec_strb  <= head_mask | (8'd1 << row_spec_index[2:0]);
      end
      if (row_last) begin
        spec_rows <= row_number + 1'b1;
      end
    end
  end

  // Per-beam tile state
  integer beam_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_live <= {FDMT_BEAMS{1'b0}};
      for (beam_index = 0; beam_index < FDMT_BEAMS; beam_index = beam_index + 1) begin
        beam_mask[beam_index]   <= 8'd0;
        beam_tile[beam_index]   <= {(IW - 3) {1'b0}};
        beam_newest[beam_index] <= {IW{1'b0}};
      end
    end else begin
      if (flush_done) begin
        beam_mask[flush_beam] <= 8'd0;
      end
      if (row_go && row_first) begin
        beam_live[row_spec_beam]   <= 1'b1;
        beam_newest[row_spec_beam] <= row_spec_index;
        beam_tile[row_spec_beam]   <= row_spec_index[IW-1:3];
        if (row_spec_index[2:0] == 3'd7) begin
          beam_mask[row_spec_beam] <= 8'd0;
        end else begin
          beam_mask[row_spec_beam] <= head_mask | (8'd1 << row_spec_index[2:0]);
        end
      end
    end
  end

  // Slot RAMs. A row's slot is written as it arrives, and slot 7 reads the other seven.
  // Every slot registers its own request a clock before the RAM, kept by attribute, because in
  // the large build one net otherwise drives the address or data pins of all 56 macros.
  wire [FDMT_ROW_W-1:0] slot_rdata[0:SLOTS-1];
  wire slot_read = (row_go && row_is_beat) || flush_go;
  wire [TILE_ADDR_W-1:0] slot_addr = flush_active ? flush_addr : row_addr;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [2:0] SLOT_ID = slot;
      wire slot_write = row_go && row_inside && (row_slot == SLOT_ID);
      reg request_en;
      reg request_we;
      reg [TILE_ADDR_W-1:0] request_addr;
      reg [FDMT_ROW_W-1:0] request_wdata;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          request_en <= 1'b0;
          request_we <= 1'b0;
        end else begin
          request_en <= slot_write || slot_read;
          request_we <= slot_write;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        request_addr  <= slot_addr;
        request_wdata <= row_value;
      end

      mfb_ram_sp #(
          .WIDTH (FDMT_ROW_W),
          .DEPTH (TILE_DEPTH),
          .ADDR_W(TILE_ADDR_W)
      ) u_slot_ram (
          .clk      (clk),
          .ram_en   (request_en),
          .ram_we   (request_we),
          .ram_addr (request_addr),
          .ram_wdata(request_wdata),
          .ram_rdata(slot_rdata[slot])
      );
    end
  endgenerate

  // Request and read stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_s1 <= 1'b0;
      beat_s2 <= 1'b0;
    end else begin
      beat_s1 <= slot_read;
      beat_s2 <= beat_s1;
    end
  end

  always @(posedge clk) begin
    if (flush_go) begin
      beat_value_s1 <= {FDMT_ROW_W{1'b0}};
      beat_addr_s1  <= flush_addr;
      beat_tile_s1  <= beam_tile[flush_beam][TILE_POS_W-1:0];
      beat_strb_s1  <= beam_mask[flush_beam];
      beat_last_s1  <= flush_done;
      beat_flush_s1 <= 1'b1;
    end else if (row_go) begin
      beat_value_s1 <= row_value;
      beat_addr_s1  <= row_inside ? row_addr : beam_base(row_beam);
      beat_tile_s1  <= row_index[FDMT_RING_W-1:3];
      beat_strb_s1  <= !row_inside ? 8'd0 : row_first ? (head_mask | 8'h80) : spec_strb;
      beat_last_s1  <= row_last;
      beat_flush_s1 <= 1'b0;
    end
    if (beat_s1) begin
      beat_value_s2 <= beat_value_s1;
      beat_addr_s2  <= beat_addr_s1;
      beat_tile_s2  <= beat_tile_s1;
      beat_strb_s2  <= beat_strb_s1;
      beat_last_s2  <= beat_last_s1;
      beat_flush_s2 <= beat_flush_s1;
    end
  end

  // The beat: slot s in bytes 2s and 2s+1, the ring position of the tile from the index
  wire [FDMT_AXI_DATA_W-1:0] beat_data;
  wire [15:0] beat_strb;

  genvar lane;
  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_lane
      assign beat_data[lane*FDMT_ROW_W+:FDMT_ROW_W] = slot_rdata[lane];
      assign beat_strb[2*lane+:2] = {2{beat_strb_s2[lane]}};
    end
  endgenerate
  assign beat_data[SLOTS*FDMT_ROW_W+:FDMT_ROW_W] = beat_flush_s2 ? {FDMT_ROW_W{1'b0}} : beat_value_s2;
  assign beat_strb[15:14] = {2{beat_strb_s2[7]}};

  wire [OFFSET_W-1:0] beat_offset = {beat_addr_s2, beat_tile_s2, 4'd0};
  // The base is 4 KB aligned, so only the bits above 12 carry
  wire [FDMT_AXI_ADDR_W-1:0] beat_address = {
    regs_base[63:12] + {{(64 - OFFSET_W) {1'b0}}, beat_offset[OFFSET_W-1:12]}, beat_offset[11:0]
  };

  // Beat FIFOs
  wire aw_pop = m_axi_awvalid && m_axi_awready;
  wire w_pop = m_axi_wvalid && m_axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wr <= {BEAT_W{1'b0}};
      aw_rd <= {BEAT_W{1'b0}};
      aw_count <= {(BEAT_W + 1) {1'b0}};
      w_wr <= {BEAT_W{1'b0}};
      w_rd <= {BEAT_W{1'b0}};
      w_count <= {(BEAT_W + 1) {1'b0}};
    end else begin
      if (beat_s2) begin
        aw_wr <= aw_wr + 1'b1;
        w_wr  <= w_wr + 1'b1;
      end
      if (aw_pop) begin
        aw_rd <= aw_rd + 1'b1;
      end
      if (w_pop) begin
        w_rd <= w_rd + 1'b1;
      end
      aw_count <= aw_count + {{BEAT_W{1'b0}}, beat_s2} - {{BEAT_W{1'b0}}, aw_pop};
      w_count  <= w_count + {{BEAT_W{1'b0}}, beat_s2} - {{BEAT_W{1'b0}}, w_pop};
    end
  end

  always @(posedge clk) begin
    if (beat_s2) begin
      aw_addr[aw_wr] <= beat_address;
      aw_last[aw_wr] <= beat_last_s2;
      w_data[w_wr]   <= beat_data;
      w_strb[w_wr]   <= beat_strb;
    end
  end

  assign m_axi_awid = {AXI_ID_W{1'b0}};
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = FDMT_AXI_SIZE_16;
  assign m_axi_awburst = FDMT_AXI_BURST_INCR;
  assign m_axi_wlast = 1'b1;

  // Tile and marker entries, pushed as a tile's first beat or a restart's first row is taken
  reg head_is_mark;
  wire b_go = m_axi_bvalid && m_axi_bready;
  wire b_error = m_axi_bresp[1];
  wire b_tile_done = b_go && order_last[order_rd];
  wire mark_go = head_is_mark;
  wire entry_pop = b_tile_done || mark_go;

  // A failed write loses its whole tile, indices 8n to 8n+7
  wire push_flush = flush_start;
  wire push_mark = row_go && row_first && head_mark;
  wire push_tile = row_go && row_first && row_is_beat;
  wire [7:0] flush_mask = beam_mask[flush_start_beam];
  wire [IW-4:0] flush_tile = beam_tile[flush_start_beam];
  wire [1:0] push_count = {1'b0, push_flush} + {1'b0, push_mark} + {1'b0, push_tile};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_wr <= {ENTRY_W{1'b0}};
      entry_rd <= {ENTRY_W{1'b0}};
      entry_count <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      entry_wr <= entry_wr + push_count;
      if (entry_pop) begin
        entry_rd <= entry_rd + 1'b1;
      end
      entry_count <= entry_count + {{(ENTRY_W - 1) {1'b0}}, push_count} -
          {{ENTRY_W{1'b0}}, entry_pop};
    end
  end

  // A restart's marker goes in before the tile of its own first spectrum
  wire [ENTRY_W-1:0] tile_slot = entry_wr + {{(ENTRY_W - 1) {1'b0}}, push_mark};

  always @(posedge clk) begin
    if (push_flush) begin
      entry_kind[entry_wr]  <= KIND_TILE;
      entry_beam[entry_wr]  <= flush_start_beam;
      entry_first[entry_wr] <= {flush_tile, 3'd0};
      entry_last[entry_wr]  <= {flush_tile, high_slot(flush_mask)};
      entry_lower[entry_wr] <= 1'b0;
    end
    if (push_mark) begin
      entry_kind[entry_wr]  <= KIND_MARK;
      entry_beam[entry_wr]  <= row_spec_beam;
      entry_first[entry_wr] <= row_spec_index;
      entry_last[entry_wr]  <= row_spec_index;
      entry_lower[entry_wr] <= head_lower;
    end
    if (push_tile) begin
      entry_kind[tile_slot]  <= KIND_TILE;
      entry_beam[tile_slot]  <= row_spec_beam;
      entry_first[tile_slot] <= {row_spec_index[IW-1:3], 3'd0};
      entry_last[tile_slot]  <= row_spec_index;
      entry_lower[tile_slot] <= 1'b0;
    end
  end

  // Response order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr <= {ORDER_W{1'b0}};
      order_rd <= {ORDER_W{1'b0}};
      order_count <= {(ORDER_W + 1) {1'b0}};
    end else begin
      if (aw_pop) begin
        order_wr <= order_wr + 1'b1;
      end
      if (b_go) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + {{ORDER_W{1'b0}}, aw_pop} - {{ORDER_W{1'b0}}, b_go};
    end
  end

  always @(posedge clk) begin
    if (aw_pop) begin
      order_last[order_wr] <= aw_last[aw_rd];
    end
  end

  // Completed tiles and markers, and a tile's error over all its beats
  reg tile_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_error <= 1'b0;
      turn_wt_valid <= 1'b0;
      turn_restart_valid <= 1'b0;
      turn_lost_valid <= 1'b0;
      turn_cnt_werr <= 1'b0;
    end else begin
      if (b_tile_done) begin
        tile_error <= 1'b0;
      end else if (b_go && b_error) begin
        tile_error <= 1'b1;
      end
      turn_wt_valid <= b_tile_done;
      turn_lost_valid <= b_tile_done && (tile_error || b_error);
      turn_restart_valid <= mark_go;
      turn_cnt_werr <= b_go && b_error;
    end
  end

  always @(posedge clk) begin
    turn_wt_beam <= entry_beam[entry_rd];
    turn_wt_index <= entry_last[entry_rd];
    turn_lost_beam <= entry_beam[entry_rd];
    turn_lost_first <= entry_first[entry_rd];
    turn_lost_last <= {entry_last[entry_rd][IW-1:3], 3'd7};
    turn_restart_beam <= entry_beam[entry_rd];
    turn_restart_index <= entry_first[entry_rd];
    turn_restart_lower <= entry_lower[entry_rd];
  end

  // Port registers
  // Every output that is not a constant is a flop loaded from the unit's next state, so that the
  // ports behave clock for clock as the decode of the current state did. In the large build the
  // clock reaches these flops late behind the macros' tree, which leaves no room in the output
  // budget of a unit laid out alone for a read multiplexer or a compare after them.
  wire flush_active_next = flush_start || (flush_active && !(flush_go && flush_done));
  wire row_valid_next = row_free ? (row_spare_valid || row_take) : row_valid;
  wire row_spare_next = !row_free && (row_spare_valid || row_take);
  wire spec_open_next = row_go ? !row_last : spec_open;
  wire [BEAT_W:0] aw_count_next = aw_count + {{BEAT_W{1'b0}}, beat_s2} - {{BEAT_W{1'b0}}, aw_pop};
  wire [BEAT_W:0] w_count_next = w_count + {{BEAT_W{1'b0}}, beat_s2} - {{BEAT_W{1'b0}}, w_pop};
  wire [ORDER_W:0] order_count_next = order_count + {{ORDER_W{1'b0}}, aw_pop} -
      {{ORDER_W{1'b0}}, b_go};
  wire [ENTRY_W:0] entry_count_next = entry_count + {{(ENTRY_W - 1) {1'b0}}, push_count} -
      {{ENTRY_W{1'b0}}, entry_pop};

  // AW and W heads, with a beat written into the next head passed straight through
  wire [BEAT_W-1:0] aw_rd_plus = aw_rd + 1'b1;
  wire [BEAT_W-1:0] w_rd_plus = w_rd + 1'b1;
  wire aw_fill_head = beat_s2 && (aw_wr == aw_rd);
  wire aw_fill_next = beat_s2 && (aw_wr == aw_rd_plus);
  wire w_fill_head = beat_s2 && (w_wr == w_rd);
  wire w_fill_next = beat_s2 && (w_wr == w_rd_plus);

  always @(posedge clk) begin
    if (aw_pop) begin
      m_axi_awaddr <= aw_fill_next ? beat_address : aw_addr[aw_rd_plus];
    end else if (aw_fill_head) begin
      m_axi_awaddr <= beat_address;
    end
    if (w_pop) begin
      m_axi_wdata <= w_fill_next ? beat_data : w_data[w_rd_plus];
      m_axi_wstrb <= w_fill_next ? beat_strb : w_strb[w_rd_plus];
    end else if (w_fill_head) begin
      m_axi_wdata <= beat_data;
      m_axi_wstrb <= beat_strb;
    end
  end

  // Kind of the next head entry, after this clock's pushes
  wire [ENTRY_W-1:0] entry_rd_next = entry_rd + {{(ENTRY_W - 1) {1'b0}}, entry_pop};
  reg kind_next;

  always @(*) begin
    kind_next = entry_kind[entry_rd_next];
    if (push_flush && (entry_wr == entry_rd_next)) begin
      kind_next = KIND_TILE;
    end
    if (push_mark && (entry_wr == entry_rd_next)) begin
      kind_next = KIND_MARK;
    end
    if (push_tile && (tile_slot == entry_rd_next)) begin
      kind_next = KIND_TILE;
    end
  end

  wire mark_next = (entry_count_next != {(ENTRY_W + 1) {1'b0}}) && (kind_next == KIND_MARK);

  // Open tiles after this clock's flush and first row
  reg any_open_next;
  reg beam_open;
  integer open_index;

  always @(*) begin
    any_open_next = 1'b0;
    for (open_index = 0; open_index < FDMT_BEAMS; open_index = open_index + 1) begin
      beam_open = (beam_mask[open_index] != 8'd0);
      if (flush_done && (flush_beam == open_index[BW-1:0])) begin
        beam_open = 1'b0;
      end
      if (row_go && row_first && (row_spec_beam == open_index[BW-1:0])) begin
        beam_open = (row_spec_index[2:0] != 3'd7);
      end
      any_open_next = any_open_next || beam_open;
    end
  end

  // Port flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_row_ready <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_bready <= 1'b0;
      head_is_mark <= 1'b0;
      turn_idle <= 1'b1;
    end else begin
      tree_row_ready <= open_q[0] && !flush_active_next && !row_spare_next;
      // An address goes out only while its response has a place in the order queue, which only
      // empties while it waits, so AWVALID never falls before AWREADY
      m_axi_awvalid <= (aw_count_next != {(BEAT_W + 1) {1'b0}}) && (order_count_next < ORDER_FULL);
      m_axi_wvalid <= (w_count_next != {(BEAT_W + 1) {1'b0}});
      m_axi_bready <= open_q[0] && !mark_next;
      head_is_mark <= mark_next;
      // Idle: no open tile, no spectrum, and nothing in flight
      turn_idle <= !any_open_next && !spec_open_next && !flush_active_next && !row_valid_next &&
          !slot_read && !beat_s1 && (aw_count_next == {(BEAT_W + 1) {1'b0}}) &&
          (w_count_next == {(BEAT_W + 1) {1'b0}}) && (order_count_next == {(ORDER_W + 1) {1'b0}}) &&
          (entry_count_next == {(ENTRY_W + 1) {1'b0}});
    end
  end

endmodule
