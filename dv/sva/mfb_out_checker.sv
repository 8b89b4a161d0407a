// Ring writer checks: bus handshakes, bursts inside the ring, and the head never overrunning the tail
module mfb_out_checker (
    clk,
    rst_n,
    regs_ring_base,
    regs_ring_size,
    regs_ring_tail,
    regs_coin_mode,
    coin_lst_valid,
    coin_lst_ready,
    coin_lst_rec,
    coin_lst_first,
    coin_lst_last,
    coin_trg_valid,
    coin_trg_rec,
    coin_trg_veto,
    m_axi_ring_awaddr,
    m_axi_ring_awlen,
    m_axi_ring_awsize,
    m_axi_ring_awvalid,
    m_axi_ring_awready,
    m_axi_ring_wdata,
    m_axi_ring_wlast,
    m_axi_ring_wvalid,
    m_axi_ring_wready,
    m_axi_ring_bvalid,
    m_axi_ring_bready,
    m_axis_trig_tdata,
    m_axis_trig_tvalid,
    m_axis_trig_tlast,
    m_axis_trig_tready,
    out_ring_head,
    trig_count,
    trig_push,
    trig_pop,
    trig_data,
    trig_head,
    out_cnt_trig_veto
);

`include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [63:0] regs_ring_base;
  input logic [20:0] regs_ring_size;
  input logic [20:0] regs_ring_tail;
  input logic [1:0] regs_coin_mode;
  input logic coin_lst_valid;
  input logic coin_lst_ready;
  input logic [MFB_REC_W-1:0] coin_lst_rec;
  input logic coin_lst_first;
  input logic coin_lst_last;
  input logic coin_trg_valid;
  input logic [MFB_TRIG_W-1:0] coin_trg_rec;
  input logic coin_trg_veto;
  input logic [63:0] m_axi_ring_awaddr;
  input logic [7:0] m_axi_ring_awlen;
  input logic [2:0] m_axi_ring_awsize;
  input logic m_axi_ring_awvalid;
  input logic m_axi_ring_awready;
  input logic [127:0] m_axi_ring_wdata;
  input logic m_axi_ring_wlast;
  input logic m_axi_ring_wvalid;
  input logic m_axi_ring_wready;
  input logic m_axi_ring_bvalid;
  input logic m_axi_ring_bready;
  input logic [63:0] m_axis_trig_tdata;
  input logic m_axis_trig_tvalid;
  input logic m_axis_trig_tlast;
  input logic m_axis_trig_tready;
  input logic [20:0] out_ring_head;
  input logic [4:0] trig_count;
  input logic trig_push;
  input logic trig_pop;
  input logic [MFB_TRIG_W-1:0] trig_data;
  input logic [MFB_TRIG_W-1:0] trig_head;
  input logic out_cnt_trig_veto;

  localparam int INDEX_W = 20;
  localparam int PAGE_BYTES = 4096;

  // The inputs may toggle at random before the first reset, so nothing is checked until
  // one has been seen.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // Fill of the ring, counting a lap when the wrap bits differ
  function automatic longint ring_fill(input logic [20:0] head, input logic [20:0] tail,
                                       input logic [20:0] size);
    longint distance;
    distance = longint'(head[INDEX_W-1:0]) - longint'(tail[INDEX_W-1:0]);
    if (head[INDEX_W] != tail[INDEX_W]) distance += longint'(size);
    return distance;
  endfunction

  // Handshakes
  assert property (m_axi_ring_awvalid && !m_axi_ring_awready |=>
                   m_axi_ring_awvalid && $stable(m_axi_ring_awaddr) && $stable(m_axi_ring_awlen))
  else $error("ring AW changed before it was taken");

  assert property (m_axi_ring_wvalid && !m_axi_ring_wready |=>
                   m_axi_ring_wvalid && $stable(m_axi_ring_wdata) && $stable(m_axi_ring_wlast))
  else $error("ring W changed before it was taken");

  assert property (m_axis_trig_tvalid && !m_axis_trig_tready |=>
                   m_axis_trig_tvalid && $stable(m_axis_trig_tdata) && $stable(m_axis_trig_tlast))
  else $error("trigger beat changed before it was taken");

  assert property (coin_lst_valid && !coin_lst_ready |=>
                   coin_lst_valid && $stable(coin_lst_rec) && $stable(coin_lst_first) &&
                   $stable(coin_lst_last))
  else $error("list record changed before it was taken");

  // Trigger queue: sixteen entries of two beats each
  localparam int TRIG_DEPTH = 16;

  assert property (trig_count <= TRIG_DEPTH)
  else $error("trigger queue holds %0d entries", trig_count);

  assert property (trig_push && !trig_pop |-> trig_count < TRIG_DEPTH)
  else $error("trigger pushed into a full queue");

  assert property (trig_pop |-> trig_count != 0)
  else $error("trigger popped from an empty queue");

  assert property (##1 trig_count == $past(trig_count) + $past(trig_push) - $past(trig_pop))
  else $error("trigger queue count lost track of a push or pop");

  assert property (m_axis_trig_tvalid == (trig_count != 0))
  else $error("trigger stream valid disagrees with the queue");

  // Trigger source: accepted list records with coincidence off, the coincidence stage's
  // trigger port otherwise, and a vetoed record never
  a_trig_from_list :
  assert property (regs_coin_mode == MFB_COIN_MODE_OFF && trig_push |->
                   coin_lst_valid && coin_lst_ready && trig_data == coin_lst_rec[MFB_TRIG_W-1:0])
  else $error("trigger queued with coincidence off that is not an accepted list record");

  a_trig_from_coin :
  assert property (regs_coin_mode != MFB_COIN_MODE_OFF && trig_push |->
                   coin_trg_valid && !coin_trg_veto && trig_data == coin_trg_rec)
  else $error("trigger queued with coincidence on that is not an offered, unvetoed record");

  a_veto_never_queued :
  assert property (regs_coin_mode != MFB_COIN_MODE_OFF && coin_trg_valid && coin_trg_veto |->
                   !trig_push)
  else $error("vetoed trigger queued");

  a_veto_count_source :
  assert property (out_cnt_trig_veto |->
                   $past(regs_coin_mode != MFB_COIN_MODE_OFF && coin_trg_valid && coin_trg_veto))
  else $error("veto counted without a vetoed record offered with coincidence on");

  c_veto_counted :
  cover property (out_cnt_trig_veto);

  logic trig_second_beat;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_second_beat <= 1'b0;
    end else if (m_axis_trig_tvalid && m_axis_trig_tready) begin
      trig_second_beat <= !trig_second_beat;
    end
  end

  assert property (m_axis_trig_tvalid |-> m_axis_trig_tlast == trig_second_beat)
  else $error("trigger tlast not on the second beat of its entry");

  // The data register is loaded a clock ahead, so it must show the head entry's current half
  a_trig_data_head :
  assert property (m_axis_trig_tvalid |->
                   m_axis_trig_tdata == (trig_second_beat ? trig_head[127:64] : trig_head[63:0]))
  else $error("trigger data is not the head entry's current beat");

  // Bursts: two 16-byte beats inside the ring and inside one 4 KB page
  assert property (m_axi_ring_awvalid |-> m_axi_ring_awlen == 8'd1 && m_axi_ring_awsize == 3'd4 &&
                   m_axi_ring_awaddr[4:0] == 5'd0 &&
                   (m_axi_ring_awaddr % PAGE_BYTES) + 32 <= PAGE_BYTES)
  else $error("ring burst shape wrong at 0x%h", m_axi_ring_awaddr);

  assert property (m_axi_ring_awvalid |-> m_axi_ring_awaddr >= regs_ring_base &&
                   m_axi_ring_awaddr - regs_ring_base < 64'(regs_ring_size) * 32)
  else $error("ring write at 0x%h lies outside the ring", m_axi_ring_awaddr);

  // The head never passes the tail by more than the ring size
  assert property (regs_ring_size != 21'd0 |->
                   ring_fill(out_ring_head, regs_ring_tail, regs_ring_size) >= 0 &&
                   ring_fill(out_ring_head, regs_ring_tail, regs_ring_size) <= longint'(regs_ring_size))
  else $error("ring overrun: head 0x%h tail 0x%h size %0d", out_ring_head, regs_ring_tail,
              regs_ring_size);

  // Every response answers a burst that was issued, and every burst ends on its second beat
  int unsigned bursts_open;
  int unsigned beats_in_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open <= 0;
      beats_in_burst <= 0;
    end else if (reset_seen) begin
      bursts_open <= bursts_open + (m_axi_ring_awvalid && m_axi_ring_awready) -
          (m_axi_ring_bvalid && m_axi_ring_bready);
      if (m_axi_ring_wvalid && m_axi_ring_wready) begin
        beats_in_burst <= m_axi_ring_wlast ? 0 : beats_in_burst + 1;
        assert (m_axi_ring_wlast == (beats_in_burst == 1))
        else $error("wlast on beat %0d of a two-beat burst", beats_in_burst);
      end
      if (m_axi_ring_bvalid && m_axi_ring_bready) begin
        assert (bursts_open != 0 || (m_axi_ring_awvalid && m_axi_ring_awready))
        else $error("write response with no burst open");
      end
    end
  end

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!m_axi_ring_awvalid && !m_axi_ring_wvalid && !m_axis_trig_tvalid && !coin_lst_ready)
      else $error("ring writer handshakes during reset");
    end
  end

endmodule
