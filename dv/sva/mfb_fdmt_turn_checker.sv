// Corner turn checks: handshakes, write shape, queue bounds, strobes of received slots only, and a
// written-through index that only moves forward within a run and never passes a beat in flight
module mfb_fdmt_turn_checker #(
    parameter int AXI_ID_W = 4
) (
    clk,
    rst_n,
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
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    turn_wt_valid,
    turn_wt_beam,
    turn_wt_index,
    turn_restart_valid,
    turn_restart_beam,
    turn_lost_valid,
    turn_lost_first,
    turn_lost_last,
    turn_cnt_werr,
    turn_idle,
    aw_count,
    w_count,
    order_count,
    entry_count,
    flush_active,
    beat_s1,
    beat_flush_s1,
    beat_strb_s1
);

`include "mfb_fdmt_defs.vh"

  localparam int BW = FDMT_BEAM_W;
  localparam int IW = FDMT_INDEX_W;
  localparam int BEAT_DEPTH = 8;
  localparam int ORDER_DEPTH = 256;
  localparam int ENTRY_DEPTH = 8;

  input logic clk;
  input logic rst_n;
  input logic tree_row_valid;
  input logic tree_row_ready;
  input logic [FDMT_ROW_W-1:0] tree_row_value;
  input logic tree_row_first;
  input logic tree_row_last;
  input logic [BW-1:0] tree_spec_beam;
  input logic [IW-1:0] tree_spec_index;
  input logic tree_spec_restart;
  input logic [AXI_ID_W-1:0] m_axi_awid;
  input logic [63:0] m_axi_awaddr;
  input logic [7:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [127:0] m_axi_wdata;
  input logic [15:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [1:0] m_axi_bresp;
  input logic turn_wt_valid;
  input logic [BW-1:0] turn_wt_beam;
  input logic [IW-1:0] turn_wt_index;
  input logic turn_restart_valid;
  input logic [BW-1:0] turn_restart_beam;
  input logic turn_lost_valid;
  input logic [IW-1:0] turn_lost_first;
  input logic [IW-1:0] turn_lost_last;
  input logic turn_cnt_werr;
  input logic turn_idle;
  input logic [3:0] aw_count;
  input logic [3:0] w_count;
  input logic [8:0] order_count;
  input logic [3:0] entry_count;
  input logic flush_active;
  input logic beat_s1;
  input logic beat_flush_s1;
  input logic [7:0] beat_strb_s1;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  wire row_taken = tree_row_valid && tree_row_ready;
  wire aw_done = m_axi_awvalid && m_axi_awready;
  wire w_done = m_axi_wvalid && m_axi_wready;
  wire b_done = m_axi_bvalid && m_axi_bready;

  // Ports closed for two clocks after reset
  logic [1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  assert property (since_reset < 2'd2 |-> !tree_row_ready && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("a port opened within two clocks of reset");

  // Handshakes
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr))
  else $error("AW changed before it was taken");

  assert property (m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb))
  else $error("W changed before it was taken");

  // Single beats of 16 bytes with ID zero, which never cross a 4 KB page
  assert property (m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == FDMT_AXI_SIZE_16 &&
                   m_axi_awburst == FDMT_AXI_BURST_INCR && m_axi_awid == '0 && m_axi_awaddr[3:0] == 4'd0)
  else $error("write burst shape wrong at 0x%h", m_axi_awaddr);

  assert property (m_axi_wvalid |-> m_axi_wlast)
  else $error("WLAST low on a single-beat write");

  // Every slot is written whole or not at all
  genvar slot;
  generate
    for (slot = 0; slot < 8; slot++) begin : g_slot
      assert property (m_axi_wvalid |-> m_axi_wstrb[2*slot+1] == m_axi_wstrb[2*slot])
      else $error("half of slot %0d strobed", slot);
    end
  endgenerate

  // A flush never writes slot 7, whose arrival closes the tile, and a closing beat always does
  assert property (beat_s1 && beat_flush_s1 |-> !beat_strb_s1[7] && beat_strb_s1 != 8'd0)
  else $error("flush strobes 0x%h", beat_strb_s1);

  // Queue bounds
  assert property (aw_count <= BEAT_DEPTH && w_count <= BEAT_DEPTH)
  else $error("beat queue overflow");

  assert property (order_count <= ORDER_DEPTH)
  else $error("response order queue overflow");

  assert property (entry_count <= ENTRY_DEPTH)
  else $error("tile queue overflow");

  assert property (b_done |-> order_count != 0)
  else $error("write response with no write outstanding");

  // The tree is held off while a flush reads the tile
  assert property (flush_active |-> !tree_row_ready)
  else $error("row taken during a flush");

  // A failed tile is a whole tile, and every error response is counted
  assert property (turn_lost_valid |-> turn_wt_valid && turn_lost_first[2:0] == 3'd0 &&
                   turn_lost_last == turn_lost_first + 7)
  else $error("lost tile %0d to %0d", turn_lost_first, turn_lost_last);

  assert property (b_done && m_axi_bresp[1] |=> turn_cnt_werr)
  else $error("write error not counted");

  assert property (turn_idle |-> order_count == 0 && aw_count == 0 && w_count == 0 && !flush_active)
  else $error("idle with writes in flight");

  // Written-through index: per beam, forward only until the next restart marker, and never past
  // the newest index taken once every restart of the beam has its marker
  logic [IW-1:0] newest[FDMT_BEAMS];
  logic [IW-1:0] written[FDMT_BEAMS];
  logic [FDMT_BEAMS-1:0] written_valid;
  logic [FDMT_BEAMS-1:0] taken;
  int unsigned marks_owed[FDMT_BEAMS];

  wire row_restarts = row_taken && tree_row_first && (tree_spec_restart || !taken[tree_spec_beam]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= '0;
      taken <= '0;
      for (int beam = 0; beam < FDMT_BEAMS; beam++) marks_owed[beam] <= 0;
    end else if (reset_seen) begin
      if (row_taken && tree_row_first) begin
        newest[tree_spec_beam] <= tree_spec_index;
        taken[tree_spec_beam]  <= 1'b1;
      end
      for (int beam = 0; beam < FDMT_BEAMS; beam++) begin
        marks_owed[beam] <= marks_owed[beam] + (row_restarts && tree_spec_beam == BW'(beam)) -
            (turn_restart_valid && turn_restart_beam == BW'(beam));
      end
      if (turn_restart_valid) begin
        assert (marks_owed[turn_restart_beam] != 0)
        else $error("restart marker of beam %0d with no restart", turn_restart_beam);
        written_valid[turn_restart_beam] <= 1'b0;
      end
      if (turn_wt_valid) begin
        assert (marks_owed[turn_wt_beam] != 0 || turn_wt_index <= newest[turn_wt_beam])
        else $error("beam %0d written through %0d, newer than its rows", turn_wt_beam, turn_wt_index);
        assert (!written_valid[turn_wt_beam] || turn_wt_index > written[turn_wt_beam])
        else $error("beam %0d written-through index went back to %0d", turn_wt_beam, turn_wt_index);
        written[turn_wt_beam] <= turn_wt_index;
        written_valid[turn_wt_beam] <= 1'b1;
      end
    end
  end

  // Reachability
  cover property (beat_s1 && beat_flush_s1 && beat_strb_s1 != 8'h7F);
  cover property (beat_s1 && !beat_flush_s1 && beat_strb_s1 != 8'hFF && beat_strb_s1 != 8'h00);
  cover property (turn_restart_valid);
  cover property (turn_lost_valid);
  cover property (m_axi_awvalid && !m_axi_awready && m_axi_wvalid && !m_axi_wready);
  cover property (tree_row_valid && !tree_row_ready && !flush_active);
  cover property (flush_active && tree_row_valid && tree_row_first && tree_spec_restart);

endmodule
