// Ingest checks: stream handshakes, FIFO bounds, block framing of the sample stream
module mfb_ingest_checker (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tlast,
    s_axis_tready,
    regs_enable,
    ingest_hdr_valid,
    ingest_hdr_ready,
    ingest_hdr_desc,
    ingest_hdr_first,
    ingest_smp_valid,
    ingest_smp_ready,
    ingest_smp_data,
    ingest_smp_pad,
    ingest_smp_last,
    ingest_smp_short,
    ingest_cnt_short,
    ingest_cnt_long,
    ingest_cnt_range,
    ingest_cnt_order,
    ingest_idle,
    ingest_bset_start,
    ingest_bset_bank,
    ingest_bank_next,
    ingest_state,
    hold_valid,
    smp_push,
    smp_count,
    hdr_valid_s1,
    hdr_count
);

`include "mfb_defs.vh"

  localparam int BEATS = MFB_BLOCK / 4;
  localparam logic [1:0] ST_ACCEPT = 2'd1;

  input logic clk;
  input logic rst_n;
  input logic [63:0] s_axis_tdata;
  input logic [MFB_TUSER_W-1:0] s_axis_tuser;
  input logic s_axis_tvalid;
  input logic s_axis_tlast;
  input logic s_axis_tready;
  input logic regs_enable;
  input logic ingest_hdr_valid;
  input logic ingest_hdr_ready;
  input logic [MFB_DESC_W-1:0] ingest_hdr_desc;
  input logic ingest_hdr_first;
  input logic ingest_smp_valid;
  input logic ingest_smp_ready;
  input logic [63:0] ingest_smp_data;
  input logic ingest_smp_pad;
  input logic ingest_smp_last;
  input logic ingest_smp_short;
  input logic ingest_cnt_short;
  input logic ingest_cnt_long;
  input logic ingest_cnt_range;
  input logic ingest_cnt_order;
  input logic ingest_idle;
  input logic ingest_bset_start;
  input logic ingest_bset_bank;
  input logic ingest_bank_next;
  input logic [1:0] ingest_state;
  input logic hold_valid;
  input logic smp_push;
  input logic [6:0] smp_count;
  input logic hdr_valid_s1;
  input logic [2:0] hdr_count;

  // Beats delivered in the current block
  int smp_beats;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_beats <= 0;
    end else if (ingest_smp_valid && ingest_smp_ready) begin
      smp_beats <= ingest_smp_last ? 0 : smp_beats + 1;
    end
  end

  // Reset
  // The handshake properties also name rst_n in both cycles, because a reset that falls between
  // the two cycles of an attempt did not end it in the simulator.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  // Input stream held by the sender
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_axis_tvalid && !s_axis_tready |=> !rst_n ||
      (s_axis_tvalid && $stable(s_axis_tdata) && $stable(s_axis_tuser) && $stable(s_axis_tlast)));

  // tready follows the enable a clock late, and in mid-block a header is always taken
  a_header_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && s_axis_tready && s_axis_tuser[0] |->
      regs_enable || $past(regs_enable) || (ingest_state == ST_ACCEPT));

  // A held header keeps the stream stopped until it has been taken up
  a_hold_stops_stream :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> !s_axis_tready);

  a_hold_between_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> ingest_state != ST_ACCEPT);

  // A set is reported with the bank that the ingest showed when it opened the set, so the
  // register file never sees a set of the old bank after the ingest has shown the new one
  a_bset_bank_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && ingest_bset_start |-> ingest_bset_bank == $past(ingest_bank_next));

  // Header FIFO
  a_hdr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ingest_hdr_valid && !ingest_hdr_ready |=> !rst_n ||
      (ingest_hdr_valid && $stable(ingest_hdr_desc) && $stable(ingest_hdr_first)));

  a_hdr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_count <= 4);

  a_hdr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_valid_s1 && (hdr_count == 4) |-> ingest_hdr_valid && ingest_hdr_ready);

  a_hdr_verdict_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_hdr_valid |-> ingest_hdr_desc[MFB_DESC_VERDICT_LSB+:2] == MFB_VERDICT_CONT);

  // Sample FIFO
  a_smp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ingest_smp_valid && !ingest_smp_ready |=> !rst_n ||
      (ingest_smp_valid && $stable(ingest_smp_data) && $stable(ingest_smp_pad) &&
       $stable(ingest_smp_last) && $stable(ingest_smp_short)));

  a_smp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) smp_count <= 64);

  a_smp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) smp_push |-> smp_count < 64);

  // Every block leaves as exactly block/4 beats
  a_smp_last_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_smp_valid |-> ingest_smp_last == (smp_beats == BEATS - 1));

  a_smp_short_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_smp_valid && ingest_smp_short |-> ingest_smp_last && ingest_smp_pad);

  a_smp_pad_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_smp_valid && ingest_smp_pad |-> ingest_smp_data == 64'd0);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_idle |-> !ingest_hdr_valid && !ingest_smp_valid);

  // Framing cases reached
  c_short : cover property (@(posedge clk) disable iff (!rst_n) ingest_cnt_short);
  c_long : cover property (@(posedge clk) disable iff (!rst_n) ingest_cnt_long);
  c_range : cover property (@(posedge clk) disable iff (!rst_n) ingest_cnt_range);
  c_order : cover property (@(posedge clk) disable iff (!rst_n) ingest_cnt_order);
  c_smp_full : cover property (@(posedge clk) disable iff (!rst_n) smp_count == 64);
  c_hdr_full : cover property (@(posedge clk) disable iff (!rst_n) hdr_count == 4);
  c_hold_disabled : cover property (@(posedge clk) disable iff (!rst_n) hold_valid && !regs_enable);

endmodule
