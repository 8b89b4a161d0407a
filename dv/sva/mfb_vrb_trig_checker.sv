// Trigger intake checks: stream handshakes, queue bounds, window items and one dump per queued trigger
module mfb_vrb_trig_checker (
    clk,
    rst_n,
    s_axis_trig_tdata,
    s_axis_trig_tlast,
    s_axis_trig_tvalid,
    s_axis_trig_tready,
    regs_ratio,
    regs_offset,
    regs_pre,
    regs_post,
    regs_delay_we,
    regs_delay_re,
    regs_delay_addr,
    regs_delay_wdata,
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
  input logic [VRB_RATIO_W-1:0] regs_ratio;
  input logic [63:0] regs_offset;
  input logic [VRB_PRE_W-1:0] regs_pre;
  input logic [VRB_PRE_W-1:0] regs_post;
  input logic regs_delay_we;
  input logic regs_delay_re;
  input logic [VRB_CHANNEL_W-1:0] regs_delay_addr;
  input logic [VRB_DELAY_W-1:0] regs_delay_wdata;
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

  // Window arithmetic of the specification, worked out here on its own. The checker keeps a
  // copy of every delay word written through the register port, and channels whose word was
  // never written are not compared, because the table is not reset.
  logic [VRB_DELAY_W-1:0] delay_copy[VRB_CHANNELS];
  logic delay_known[VRB_CHANNELS];
  initial for (int c = 0; c < VRB_CHANNELS; c++) delay_known[c] = 1'b0;

  always_ff @(posedge clk) begin
    if (regs_delay_we) begin
      delay_copy[regs_delay_addr] <= regs_delay_wdata;
      delay_known[regs_delay_addr] <= 1'b1;
    end
  end

  function automatic logic [63:0] reference_time(input logic [127:0] words);
    logic [VRB_TOA_W-1:0] toa;
    logic [VRB_TOA_W+VRB_RATIO_W-1:0] product;
    toa = {words[63:0], words[64+VRB_TW1_FRAC_LSB+:4]};
    product = toa * regs_ratio;
    return product[75:12] + regs_offset;
  endfunction

  // First frame, frame count and cut of one channel, as {cut, frames, frame}
  function automatic logic [VRB_FRAME_W+VRB_COUNT_W:0] window(input logic [127:0] words,
                                                               input logic [63:0] t,
                                                               input logic [VRB_DELAY_W-1:0] delay);
    logic [VRB_TRIAL_W-1:0] trial;
    logic [VRB_LEVEL_W-1:0] level;
    logic signed [VRB_TRIAL_W+VRB_DELAY_W:0] product;
    logic signed [VRB_TRIAL_W+VRB_DELAY_W:0] offset;
    logic [63:0] centre;
    logic [32:0] half;
    logic signed [66:0] first;
    logic signed [66:0] last;
    logic [VRB_FRAME_W-1:0] frame_first;
    logic [VRB_FRAME_W-1:0] frame_last;
    logic [VRB_FRAME_W-1:0] span;
    trial = words[64+VRB_TW1_TRIAL_LSB+:VRB_TRIAL_W];
    level = words[64+VRB_TW1_LEVEL_LSB+:VRB_LEVEL_W];
    product = $signed({1'b0, trial}) * $signed(delay);
    offset = product >>> VRB_DELAY_FRAC;
    centre = t + 64'(offset);
    half = 33'((64'(regs_ratio) << level) >> (VRB_RATIO_FRAC + 1));
    first = $signed({3'b000, centre}) - $signed({34'd0, half}) - $signed({35'd0, regs_pre});
    last = $signed({3'b000, centre}) + $signed({34'd0, half}) + $signed({35'd0, regs_post});
    if (first < 0) first = '0;
    if (last > $signed({3'b000, {64{1'b1}}})) last = {3'b000, {64{1'b1}}};
    frame_first = first[63:VRB_SAMPLE_SHIFT];
    frame_last = last[63:VRB_SAMPLE_SHIFT];
    span = frame_last - frame_first;
    if (span >= VRB_FRAME_W'(VRB_MAX_PACKETS)) return {1'b1, VRB_COUNT_W'(VRB_MAX_PACKETS), frame_first};
    return {1'b0, VRB_COUNT_W'(span + 1'b1), frame_first};
  endfunction

  // Words and reference time of the dump whose items are being taken
  logic [127:0] dump_words;
  logic [63:0] dump_t;
  always_ff @(posedge clk) begin
    if (win_take && trig_win_start) begin
      dump_words <= trig_win_words;
      dump_t <= trig_win_ref;
    end
  end

  a_start_reference_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && trig_win_start |-> trig_win_ref == reference_time(trig_win_words));

  a_channel_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_win_valid && !trig_win_start && delay_known[trig_win_channel] |->
      {trig_win_cut, trig_win_frames, trig_win_frame} ==
      window(dump_words, dump_t, delay_copy[trig_win_channel]));

  // Progress: busy for fewer than 32 clocks without an item taken, as the formal proof has it
  mfb_vrb_progress_checker #(
      .BOUND(32)
  ) u_progress (
      .clk    (clk),
      .rst_n  (rst_n),
      .waiting(trig_busy),
      .moved  (win_take),
      .ready  (rd_win_ready)
  );

  // Reset
  // A flop that saw no falling reset edge holds its power-up value until the first rising edge
  // in reset, so the checks start once the reset has been low at a rising edge.
  logic reset_held = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_held <= 1'b1;

  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !s_axis_trig_tready);

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_held |-> !trig_win_valid);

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
