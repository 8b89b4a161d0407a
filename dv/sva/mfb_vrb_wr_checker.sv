// Ring writer checks: bus handshakes, W beats against AW bursts, tags only after their data's
// OKAY, every write inside its beam's ring, and landed frames behind the newest
module mfb_vrb_wr_checker (
    clk,
    rst_n,
    regs_f,
    regs_data_base,
    regs_tag_base,
    in_beam_live,
    in_beam_newest,
    in_beam_restarts,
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
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    wr_beam_landed_valid,
    wr_beam_landed,
    aw_kind_q,
    aw_beam_q,
    aw_entry_q,
    data_go,
    tag_go,
    ring_tail,
    ring_count,
    data_resp_ptr,
    b_fire,
    b_kind,
    tag_waiting,
    w_order_count
);

`include "mfb_vrb_defs.vh"

  localparam int FW = VRB_FRAME_W;
  localparam int BW = VRB_BEAM_W;
  localparam int RW = VRB_RESTARTS_W;
  localparam int DEPTH = VRB_WR_PACKETS;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PAGE_BYTES = 4096;

  input logic clk;
  input logic rst_n;
  input logic [VRB_F_W-1:0] regs_f;
  input logic [63:0] regs_data_base;
  input logic [63:0] regs_tag_base;
  input logic [VRB_BEAMS-1:0] in_beam_live;
  input logic [VRB_BEAMS*FW-1:0] in_beam_newest;
  input logic [VRB_BEAMS*RW-1:0] in_beam_restarts;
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
  input logic [1:0] m_axi_bresp;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [VRB_BEAMS-1:0] wr_beam_landed_valid;
  input logic [VRB_BEAMS*FW-1:0] wr_beam_landed;
  input logic aw_kind_q;
  input logic [BW-1:0] aw_beam_q;
  input logic [PTR_W-1:0] aw_entry_q;
  input logic data_go;
  input logic tag_go;
  input logic [PTR_W-1:0] ring_tail;
  input logic [COUNT_W-1:0] ring_count;
  input logic [PTR_W-1:0] data_resp_ptr;
  input logic b_fire;
  input logic b_kind;
  input logic [COUNT_W-1:0] tag_waiting;
  input logic [2:0] w_order_count;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Handshakes
  assert property (m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen))
  else $error("AW changed before it was taken");

  assert property (m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast))
  else $error("W changed before it was taken");

  assert property (m_axi_wvalid |-> m_axi_wstrb == 16'hFFFF)
  else $error("W beat with strobes %h", m_axi_wstrb);

  // Burst shape: a whole packet or a tag, aligned, inside one 4 KB page
  assert property (m_axi_awvalid |-> m_axi_awsize == VRB_AXI_SIZE_16 && m_axi_awburst == VRB_AXI_BURST_INCR &&
                   (aw_kind_q ? (m_axi_awlen == 8'd0 && m_axi_awaddr[3:0] == 4'd0) :
                    (m_axi_awlen == 8'(VRB_DATA_BEATS - 1) &&
                     m_axi_awaddr[VRB_PACKET_SHIFT-1:0] == '0)) &&
                   (m_axi_awaddr % PAGE_BYTES) + (m_axi_awlen + 1) * 16 <= PAGE_BYTES)
  else $error("burst of %0d beats at %h", m_axi_awlen + 1, m_axi_awaddr);

  // Every write inside the ring of its packet's beam: base + [b, b + 1) * 2^F * channels * size
  function automatic logic in_ring(input logic [63:0] address, input logic [63:0] base, input int shift,
                                   input logic [BW-1:0] beam, input logic [VRB_F_W-1:0] f);
    logic [63:0] offset;
    offset = address - base;
    return (offset >> (int'(f) + VRB_CHANNEL_W + shift)) == 64'(beam);
  endfunction

  assert property (m_axi_awvalid |-> (aw_kind_q ?
                   in_ring(m_axi_awaddr, regs_tag_base, 4, aw_beam_q, regs_f) :
                   in_ring(m_axi_awaddr, regs_data_base, VRB_PACKET_SHIFT, aw_beam_q, regs_f)))
  else $error("%s write at %h outside the ring of beam %0d", aw_kind_q ? "tag" : "data", m_axi_awaddr, aw_beam_q);

  // W beats against the bursts offered on AW, which fix the order even before they are taken
  logic aw_taken_last;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aw_taken_last <= 1'b1;
    else aw_taken_last <= !m_axi_awvalid || m_axi_awready;
  end
  wire aw_new = m_axi_awvalid && aw_taken_last;

  int unsigned burst_beats[$];
  int unsigned beat_number;
  int outstanding;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_beats.delete();
      beat_number <= 0;
      outstanding <= 0;
    end else if (reset_seen) begin
      if (m_axi_wvalid && m_axi_wready) begin
        assert (burst_beats.size() != 0 || aw_new)
        else $error("W beat with no burst offered on AW");
      end
      if (aw_new) burst_beats.push_back(m_axi_awlen + 1);
      if (m_axi_wvalid && m_axi_wready && burst_beats.size() != 0) begin
        assert (m_axi_wlast == (beat_number + 1 == burst_beats[0]))
        else $error("wlast %0b on beat %0d of a %0d-beat burst", m_axi_wlast, beat_number + 1, burst_beats[0]);
        if (m_axi_wlast) begin
          void'(burst_beats.pop_front());
          beat_number <= 0;
        end else begin
          beat_number <= beat_number + 1;
        end
      end
      assert (!(m_axi_bvalid && m_axi_bready) || outstanding > 0)
      else $error("write response with no burst outstanding");
      outstanding <= outstanding + int'(m_axi_awvalid && m_axi_awready) - int'(m_axi_bvalid && m_axi_bready);
    end
  end

  // A tag goes out only for an entry whose data burst was answered OKAY
  logic [DEPTH-1:0] data_okay;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_okay <= '0;
    end else begin
      if (data_go) data_okay[ring_tail] <= 1'b0;
      if (b_fire && !b_kind) data_okay[data_resp_ptr] <= !m_axi_bresp[1];
    end
  end

  assert property (aw_new && aw_kind_q |-> data_okay[aw_entry_q])
  else $error("tag of entry %0d offered before its data was answered OKAY", aw_entry_q);

  assert property (!(data_go && tag_go))
  else $error("data and tag offered in one clock");

  // Bounds of the ring and the queues
  assert property (ring_count <= COUNT_W'(DEPTH) && tag_waiting <= ring_count && w_order_count <= 3'd4)
  else $error("queue bounds: ring %0d, tags waiting %0d, W order %0d", ring_count, tag_waiting, w_order_count);

  assert property (data_go |-> ring_count < COUNT_W'(DEPTH))
  else $error("packet taken into a full ring");

  // Landed frames stay two behind the newest and only move forward within one start
  for (genvar beam = 0; beam < VRB_BEAMS; beam++) begin : g_beam
    wire [FW-1:0] landed = wr_beam_landed[beam*FW+:FW];
    wire [FW-1:0] newest = in_beam_newest[beam*FW+:FW];
    wire [RW-1:0] restarts = in_beam_restarts[beam*RW+:RW];

    assert property (wr_beam_landed_valid[beam] |-> in_beam_live[beam] && {1'b0, landed} + 2 <= {1'b0, newest})
    else $error("beam %0d landed %0d with newest %0d", beam, landed, newest);

    // The last values are kept here, as in the intake's checker, rather than taken from $past
    logic [FW-1:0] landed_last;
    logic [RW-1:0] restarts_last;
    logic valid_last;
    always_ff @(posedge clk) begin
      landed_last <= landed;
      restarts_last <= restarts;
      valid_last <= wr_beam_landed_valid[beam];
    end

    assert property (wr_beam_landed_valid[beam] && valid_last && restarts == restarts_last |->
                     landed >= landed_last)
    else $error("beam %0d landed frame went back from %0d to %0d", beam, landed_last, landed);
  end

endmodule
