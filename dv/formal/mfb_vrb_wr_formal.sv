// Every write of the ring writer stays inside its beam's ring, and with TAG_ORDER set no tag goes
// out before its data's OKAY, against free packets, free bus responses and any fixed ring settings.
// LEMMAS adds the invariants that make the tag order inductive.
module mfb_vrb_wr_formal #(
    parameter TAG_ORDER = 0,
    parameter LEMMAS = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] regs_epoch,
    input logic [4:0] regs_f,
    input logic [63:0] regs_data_base,
    input logic [63:0] regs_tag_base,
    input logic [1:0] in_beam_live,
    input logic [119:0] in_beam_newest,
    input logic [15:0] in_beam_restarts,
    input logic [119:0] in_beam_prev,
    input logic [1:0] in_beam_span,
    input logic [1:0] in_hdr_fresh,
    input logic in_acc_valid,
    input logic in_acc_beam,
    input logic in_acc_fresh,
    input logic [1:0] in_acc_shift,
    input logic in_acc_keep,
    input logic in_acc_class,
    input logic in_drop_valid,
    input logic in_drop_beam,
    input logic in_drop_class,
    input logic in_pkt_valid,
    input logic in_pkt_beam,
    input logic [3:0] in_pkt_channel,
    input logic [59:0] in_pkt_frame,
    input logic [7:0] in_pkt_restarts,
    input logic in_pkt_class,
    input logic in_pkt_span,
    input logic in_beat_valid,
    input logic [127:0] in_beat_data,
    input logic in_beat_last,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid
);

`include "mfb_vrb_defs.vh"

  logic [63:0] m_axi_awaddr;
  logic m_axi_awvalid;

  mfb_vrb_wr dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_epoch          (regs_epoch),
      .regs_f              (regs_f),
      .regs_data_base      (regs_data_base),
      .regs_tag_base       (regs_tag_base),
      .in_beam_live        (in_beam_live),
      .in_beam_newest      (in_beam_newest),
      .in_beam_closed      ({in_beam_newest[119:60] - 60'd2, in_beam_newest[59:0] - 60'd2}),
      .in_beam_restarts    (in_beam_restarts),
      .in_beam_prev        (in_beam_prev),
      .in_beam_span        (in_beam_span),
      .in_hdr_fresh        (in_hdr_fresh),
      .in_acc_valid        (in_acc_valid),
      .in_acc_beam         (in_acc_beam),
      .in_acc_fresh        (in_acc_fresh),
      .in_acc_shift        (in_acc_shift),
      .in_acc_keep         (in_acc_keep),
      .in_acc_class        (in_acc_class),
      .in_drop_valid       (in_drop_valid),
      .in_drop_beam        (in_drop_beam),
      .in_drop_class       (in_drop_class),
      .in_pkt_valid        (in_pkt_valid),
      .wr_pkt_ready        (),
      .in_pkt_beam         (in_pkt_beam),
      .in_pkt_channel      (in_pkt_channel),
      .in_pkt_frame        (in_pkt_frame),
      .in_pkt_restarts     (in_pkt_restarts),
      .in_pkt_class        (in_pkt_class),
      .in_pkt_span         (in_pkt_span),
      .in_beat_valid       (in_beat_valid),
      .wr_beat_ready       (),
      .in_beat_data        (in_beat_data),
      .in_beat_last        (in_beat_last),
      .m_axi_awid          (),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (),
      .m_axi_awsize        (),
      .m_axi_awburst       (),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (),
      .m_axi_wstrb         (),
      .m_axi_wlast         (),
      .m_axi_wvalid        (),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (4'd0),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (),
      .wr_beam_landed_valid(),
      .wr_beam_landed      (),
      .wr_cnt_pkt          (),
      .wr_cnt_err          (),
      .wr_busy             ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // Ring settings are fixed while packets flow, because they are written only while drained
  logic [4:0] f_first;
  logic [63:0] data_base_first;
  logic [63:0] tag_base_first;
  always_ff @(posedge clk) begin
    if (init) begin
      f_first <= regs_f;
      data_base_first <= regs_data_base;
      tag_base_first <= regs_tag_base;
    end
  end

  always_comb begin
    assume (regs_f >= VRB_F_MIN && regs_f <= VRB_F_MAX);
    assume (regs_data_base[VRB_PACKET_SHIFT-1:0] == '0);
    assume (regs_tag_base[3:0] == 4'd0);
    if (!init) begin
      assume (regs_f == f_first);
      assume (regs_data_base == data_base_first);
      assume (regs_tag_base == tag_base_first);
    end
  end

  // An offered packet holds until the writer takes it, as the input unit's checker asserts
  logic pkt_held;
  logic pkt_beam_last;
  logic [3:0] pkt_channel_last;
  logic [59:0] pkt_frame_last;
  logic [7:0] pkt_restarts_last;
  always_ff @(posedge clk) begin
    pkt_held <= rst_n && in_pkt_valid && !dut.wr_pkt_ready;
    pkt_beam_last <= in_pkt_beam;
    pkt_channel_last <= in_pkt_channel;
    pkt_frame_last <= in_pkt_frame;
    pkt_restarts_last <= in_pkt_restarts;
  end
  always_comb begin
    if (!init && rst_n && pkt_held) begin
      assume (in_pkt_valid && in_pkt_beam == pkt_beam_last && in_pkt_channel == pkt_channel_last &&
              in_pkt_frame == pkt_frame_last && in_pkt_restarts == pkt_restarts_last);
    end
  end

  // The offered address, less its base, divided by the beam's ring is the burst's beam
  wire [63:0] base = dut.aw_kind_q ? regs_tag_base : regs_data_base;
  wire [5:0] shift = dut.aw_kind_q ? 6'd4 : 6'(VRB_PACKET_SHIFT);
  wire [63:0] offset = m_axi_awaddr - base;
  wire [63:0] ring_index = offset >> (6'(regs_f) + 6'(VRB_CHANNEL_W) + shift);

  always_comb begin
    if (!init && rst_n && m_axi_awvalid) begin
      assert (ring_index == 64'(dut.aw_beam_q));
    end
  end

  // The memory answers only bursts it has taken
  logic [7:0] owed;
  always_ff @(posedge clk) begin
    if (!rst_n) owed <= 8'd0;
    else owed <= owed + 8'(m_axi_awvalid && m_axi_awready) - 8'(m_axi_bvalid && dut.m_axi_bready);
  end
  always_comb assume (!m_axi_bvalid || owed != 8'd0);

  // A tag is offered only for an entry whose data burst was answered OKAY
  logic [VRB_WR_PACKETS-1:0] data_okay;
  logic aw_taken_last;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_okay <= '0;
      aw_taken_last <= 1'b1;
    end else begin
      if (dut.data_go) data_okay[dut.ring_tail] <= 1'b0;
      if (dut.b_fire && !dut.b_kind) data_okay[dut.data_resp_ptr] <= !m_axi_bresp[1];
      aw_taken_last <= !m_axi_awvalid || m_axi_awready;
    end
  end

  always_comb begin
    if (TAG_ORDER && !init && rst_n && m_axi_awvalid && aw_taken_last && dut.aw_kind_q) begin
      assert (data_okay[dut.aw_entry_q]);
    end
  end

  // Lemmas that make the tag order inductive: the ring, the answered data bursts as a prefix of
  // it, the outstanding bursts in order, and the tag queue's entries all answered OKAY
  localparam int DEPTH = VRB_WR_PACKETS;
  localparam int PW = $clog2(DEPTH);
  logic [DEPTH-1:0] answered;
  logic [7:0] bursts_open;
  logic [7:0] tags_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered <= '0;
      bursts_open <= '0;
      tags_open <= '0;
    end else begin
      if (dut.data_go) answered[dut.ring_tail] <= 1'b0;
      if (dut.b_fire && !dut.b_kind) answered[dut.data_resp_ptr] <= 1'b1;
      bursts_open <= bursts_open + 8'(dut.data_go || dut.tag_go) - 8'(dut.b_fire);
      tags_open <= tags_open + 8'(dut.tag_go) - 8'(dut.tag_answer);
    end
  end

  function automatic logic [PW-1:0] at(input logic [PW-1:0] base, input int offset);
    return PW'(int'(base) + offset);
  endfunction

  int answered_count;
  int data_open;
  int tag_kinds;
  always_comb begin
    answered_count = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(dut.ring_count) && answered[at(dut.ring_head, i)]) answered_count++;
    end
    data_open = 0;
    tag_kinds = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(bursts_open)) begin
        if (dut.b_order[at(dut.b_order_rd, i)]) tag_kinds++;
        else data_open++;
      end
    end
  end

  always_comb begin
    if (TAG_ORDER && LEMMAS && !init && rst_n) begin
      assert (int'(dut.ring_count) <= DEPTH);
      assert (dut.ring_tail == at(dut.ring_head, int'(dut.ring_count)));
      assert (dut.data_resp_ptr == at(dut.ring_head, answered_count));
      for (int i = 1; i < DEPTH; i++) begin
        if (i < int'(dut.ring_count) && answered[at(dut.ring_head, i)]) assert (answered[at(dut.ring_head, i - 1)]);
      end
      for (int i = 0; i < DEPTH; i++) begin
        if (i < int'(dut.ring_count) && !answered[at(dut.ring_head, i)]) assert (!dut.ring_ended[at(dut.ring_head, i)]);
      end
      assert (int'(bursts_open) <= DEPTH);
      assert (dut.b_order_wr == at(dut.b_order_rd, int'(bursts_open)));
      assert (int'(owed) + int'(m_axi_awvalid) == int'(bursts_open));
      assert (data_open == int'(dut.ring_count) - answered_count);
      assert (tag_kinds == int'(tags_open));
      assert (dut.tag_stage_ptr == at(dut.tag_resp_ptr, int'(tags_open) + int'(dut.tag_staged)));
      assert (dut.tag_push_ptr == at(dut.tag_stage_ptr, int'(dut.tag_waiting)));
      assert (int'(tags_open) + int'(dut.tag_staged) + int'(dut.tag_waiting) <= answered_count);
      for (int i = 0; i < DEPTH; i++) begin
        if (i < int'(tags_open) + int'(dut.tag_staged) + int'(dut.tag_waiting)) begin
          assert (data_okay[dut.tag_entry[at(dut.tag_resp_ptr, i)]]);
          assert (answered[dut.tag_entry[at(dut.tag_resp_ptr, i)]]);
          assert (!dut.ring_ended[dut.tag_entry[at(dut.tag_resp_ptr, i)]]);
          assert (int'(PW'(dut.tag_entry[at(dut.tag_resp_ptr, i)] - dut.ring_head)) < int'(dut.ring_count));
        end
        if (i >= 1 && i < int'(tags_open) + int'(dut.tag_staged) + int'(dut.tag_waiting)) begin
          assert (PW'(dut.tag_entry[at(dut.tag_resp_ptr, i - 1)] - dut.ring_head) <
                  PW'(dut.tag_entry[at(dut.tag_resp_ptr, i)] - dut.ring_head));
        end
      end
      if (dut.tag_staged) assert (dut.tag_staged_entry == dut.tag_entry[at(dut.tag_stage_ptr, -1)]);
      if (m_axi_awvalid) begin
        assert (bursts_open != 0 && dut.b_order[at(dut.b_order_wr, -1)] == dut.aw_kind_q);
        if (!dut.aw_kind_q) begin
          assert (dut.ring_count != 0 && dut.aw_entry_q == at(dut.ring_tail, -1) && !answered[dut.aw_entry_q]);
        end
      end
      if (m_axi_awvalid && dut.aw_kind_q) begin
        assert (tags_open != 0 && dut.aw_entry_q == dut.tag_entry[at(dut.tag_resp_ptr, int'(tags_open) - 1)]);
      end
    end
  end

endmodule
