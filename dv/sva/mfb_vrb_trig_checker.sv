// Trigger intake checks: stream handshakes, queue bounds, window items and one dump per queued trigger
module mfb_vrb_trig_checker (
    clk,
    rst_n,
    s_axis_trig_tdata,
    s_axis_trig_tlast,
    s_axis_trig_tvalid,
    s_axis_trig_tready,
    regs_delay_we,
    regs_delay_re,
    trig_win_valid,
    rd_win_ready,
    trig_win_start,
    trig_win_words,
    trig_win_ref,
    trig_win_beam,
    trig_win_channel,
    trig_win_frame,
    trig_win_frames,
    trig_win_cut,
    trig_win_last,
    trig_busy,
    trig_cnt_queued,
    trig_cnt_drop,
    queue_count,
    queue_push,
    queue_pop,
    sweep_busy
);

`include "mfb_vrb_defs.vh"

  localparam int OUTSTANDING = VRB_TRIG_DEPTH + 3;
  localparam int BOARD_W = $clog2(OUTSTANDING + 1);

  input logic clk;
  input logic rst_n;
  input logic [63:0] s_axis_trig_tdata;
  input logic s_axis_trig_tlast;
  input logic s_axis_trig_tvalid;
  input logic s_axis_trig_tready;
  input logic regs_delay_we;
  input logic regs_delay_re;
  input logic trig_win_valid;
  input logic rd_win_ready;
  input logic trig_win_start;
  input logic [127:0] trig_win_words;
  input logic [63:0] trig_win_ref;
  input logic [VRB_BEAM_W-1:0] trig_win_beam;
  input logic [VRB_CHANNEL_W-1:0] trig_win_channel;
  input logic [VRB_FRAME_W-1:0] trig_win_frame;
  input logic [VRB_COUNT_W-1:0] trig_win_frames;
  input logic trig_win_cut;
  input logic trig_win_last;
  input logic trig_busy;
  input logic trig_cnt_queued;
  input logic trig_cnt_drop;
  input logic [VRB_TRIG_W-1:0] queue_count;
  input logic queue_push;
  input logic queue_pop;
  input logic sweep_busy;

  wire win_take = trig_win_valid && rd_win_ready;

  // Words of the queued triggers whose start item has not been taken, oldest first
  logic [127:0] board[OUTSTANDING];
  logic [BOARD_W-1:0] board_count;
  logic [63:0] word0_seen;
  logic in_dump;
  logic [VRB_CHANNEL_W-1:0] next_channel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      board_count <= '0;
      in_dump <= 1'b0;
      next_channel <= '0;
    end else begin
      if (win_take && trig_win_start) begin
        for (int i = 0; i < OUTSTANDING - 1; i++) board[i] <= board[i+1];
        if (queue_push) board[board_count-1] <= {s_axis_trig_tdata, word0_seen};
        board_count <= board_count + BOARD_W'(queue_push) - 1'b1;
      end else if (queue_push) begin
        board[board_count] <= {s_axis_trig_tdata, word0_seen};
        board_count <= board_count + 1'b1;
      end
      if (win_take) begin
        in_dump <= trig_win_start || !trig_win_last;
        next_channel <= trig_win_start ? '0 : next_channel + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_trig_tvalid && s_axis_trig_tready && !s_axis_trig_tlast) word0_seen <= s_axis_trig_tdata;
  end

  // Reset
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_trig_tready);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !trig_win_valid);

  // Trigger stream held by the sender
  a_trig_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_axis_trig_tvalid && !s_axis_trig_tready |=> !rst_n ||
      (s_axis_trig_tvalid && $stable(s_axis_trig_tdata) && $stable(s_axis_trig_tlast)));

  // Queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= VRB_TRIG_DEPTH);

  a_tready_low_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count == VRB_TRIG_DEPTH |-> !s_axis_trig_tready);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_count < VRB_TRIG_DEPTH);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != 0);

  a_queued_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) |-> trig_cnt_queued == $past(queue_push));

  a_one_event_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !(trig_cnt_queued && trig_cnt_drop));

  // Window items held by the sweep until taken
  a_win_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && trig_win_valid && !rd_win_ready |=> !rst_n ||
      (trig_win_valid && $stable(trig_win_start) && $stable(trig_win_words) &&
       $stable(trig_win_ref) && $stable(trig_win_beam) && $stable(trig_win_channel) &&
       $stable(trig_win_frame) && $stable(trig_win_frames) && $stable(trig_win_cut) &&
       $stable(trig_win_last)));

  // Channel items: frames between 1 and MAXP, a cut range is MAXP long
  a_win_frames_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && !trig_win_start |->
      trig_win_frames >= 1 && trig_win_frames <= VRB_MAX_PACKETS);

  a_win_cut_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && !trig_win_start && trig_win_cut |-> trig_win_frames == VRB_MAX_PACKETS);

  // A dump is a start item, then channels 0 up in order, the last one marked
  a_start_between_dumps :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && trig_win_start |-> !in_dump && !trig_win_last);

  a_channel_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && !trig_win_start |-> in_dump && trig_win_channel == next_channel);

  a_last_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && !trig_win_start |->
      trig_win_last == (trig_win_channel == VRB_CHANNEL_W'(VRB_CHANNELS - 1)));

  // Every queued trigger gives one start item, in queue order
  a_start_has_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && trig_win_start |-> board_count != 0);

  a_start_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && trig_win_start |-> trig_win_words == board[0]);

  a_start_beam :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && trig_win_start |->
      trig_win_beam == trig_win_words[64+VRB_TW1_BEAM_LSB+:VRB_BEAM_W]);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) board_count <= OUTSTANDING);

  // Busy until the last item of the last trigger is taken
  a_idle_means_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !trig_busy |-> board_count == 0 && !in_dump && !trig_win_valid);

  // The registers reach the delay table only while no window is being formed
  a_delay_port_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_delay_we || regs_delay_re |-> !sweep_busy);

endmodule
