// Trigger intake of the ring-buffer controller: framing, drops and the trigger queue
//
// Each trigger arrives as two beats. A misplaced tlast, a disabled block or a beam outside the
// build drops it with a count, and every other trigger enters the queue, which holds tready low
// while it is full. The head of the queue goes to the reference-time unit, and the sweep turns
// each trigger into its start item and one window item per channel.
module mfb_vrb_trig (
    clk,
    rst_n,
    s_axis_trig_tdata,
    s_axis_trig_tlast,
    s_axis_trig_tvalid,
    s_axis_trig_tready,
    regs_enable,
    regs_ratio,
    regs_offset,
    regs_pre,
    regs_post,
    regs_delay_we,
    regs_delay_re,
    regs_delay_addr,
    regs_delay_wdata,
    trig_delay_rdata,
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
    trig_cnt_drop
);

  `include "mfb_vrb_defs.vh"

  localparam QUEUE_ADDR_W = $clog2(VRB_TRIG_DEPTH);
  localparam QUEUE_W = 128;
  localparam [VRB_TRIG_W-1:0] QUEUE_FULL = VRB_TRIG_DEPTH;
  localparam [3:0] BEAM_LIMIT = VRB_BEAMS;

  input wire clk;
  input wire rst_n;

  input wire [63:0] s_axis_trig_tdata;
  input wire s_axis_trig_tlast;
  input wire s_axis_trig_tvalid;
  output wire s_axis_trig_tready;

  input wire regs_enable;
  input wire [VRB_RATIO_W-1:0] regs_ratio;
  input wire [63:0] regs_offset;
  input wire [VRB_PRE_W-1:0] regs_pre;
  input wire [VRB_PRE_W-1:0] regs_post;
  input wire regs_delay_we;
  input wire regs_delay_re;
  input wire [VRB_CHANNEL_W-1:0] regs_delay_addr;
  input wire [VRB_DELAY_W-1:0] regs_delay_wdata;
  output wire [VRB_DELAY_W-1:0] trig_delay_rdata;

  output wire trig_win_valid;
  input wire rd_win_ready;
  output wire trig_win_start;
  output wire [127:0] trig_win_words;
  output wire [63:0] trig_win_ref;
  output wire [VRB_BEAM_W-1:0] trig_win_beam;
  output wire [VRB_CHANNEL_W-1:0] trig_win_channel;
  output wire [VRB_FRAME_W-1:0] trig_win_frame;
  output wire [VRB_COUNT_W-1:0] trig_win_frames;
  output wire trig_win_cut;
  output wire trig_win_last;

  output wire trig_busy;
  output reg trig_cnt_queued;
  output reg trig_cnt_drop;

  // Framing
  reg trig_tready;
  reg trig_word1_due;
  reg [63:0] trig_word0;

  // Queue
  reg [QUEUE_ADDR_W-1:0] queue_wr_ptr;
  reg [QUEUE_ADDR_W-1:0] queue_rd_ptr;
  reg [VRB_TRIG_W-1:0] queue_count;
  wire [QUEUE_W-1:0] queue_rdata;

  // Reference time and sweep
  wire ref_pop;
  wire ref_valid;
  wire ref_busy;
  wire [127:0] ref_words;
  wire [63:0] ref_t;
  wire [VRB_PRE_W:0] ref_low;
  wire [VRB_PRE_W:0] ref_high;
  wire [VRB_TRIAL_W-1:0] ref_trial;
  wire [VRB_BEAM_W-1:0] ref_beam;
  wire sweep_take;
  wire sweep_busy;

  // Stream beats
  assign s_axis_trig_tready = trig_tready;

  wire take = s_axis_trig_tvalid && trig_tready;
  wire [2:0] take_beam = s_axis_trig_tdata[VRB_TW1_BEAM_LSB+:3];
  wire beam_in_build = ({1'b0, take_beam} < BEAM_LIMIT);
  wire take_word0 = take && !trig_word1_due && !s_axis_trig_tlast;
  wire take_word1 = take && trig_word1_due && s_axis_trig_tlast;
  wire queue_push = take_word1 && regs_enable && beam_in_build;
  wire trigger_drop = take && !queue_push && !take_word0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_word1_due  <= 1'b0;
      trig_cnt_queued <= 1'b0;
      trig_cnt_drop   <= 1'b0;
    end else begin
      if (take) begin
        trig_word1_due <= take_word0;
      end
      trig_cnt_queued <= queue_push;
      trig_cnt_drop   <= trigger_drop;
    end
  end

  always @(posedge clk) begin
    if (take_word0) begin
      trig_word0 <= s_axis_trig_tdata;
    end
  end

  // Queue
  wire queue_pop = ref_pop;
  wire [VRB_TRIG_W-1:0] queue_count_next = queue_count + queue_push - queue_pop;

  mfb_ram_1r1w #(
      .WIDTH (QUEUE_W),
      .DEPTH (VRB_TRIG_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue_ram (
      .clk      (clk),
      .ram_we   (queue_push),
      .ram_waddr(queue_wr_ptr),
      .ram_wdata({s_axis_trig_tdata, trig_word0}),
      .ram_re   (queue_pop),
      .ram_raddr(queue_rd_ptr),
      .ram_rdata(queue_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr <= {QUEUE_ADDR_W{1'b0}};
      queue_rd_ptr <= {QUEUE_ADDR_W{1'b0}};
      queue_count  <= {VRB_TRIG_W{1'b0}};
      trig_tready  <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
      queue_count <= queue_count_next;
      trig_tready <= (queue_count_next != QUEUE_FULL);
    end
  end

  // Reference time of the queue head
  mfb_vrb_trig_ref u_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .queue_valid(queue_count != 0),
      .ref_pop    (ref_pop),
      .queue_rdata(queue_rdata),
      .regs_ratio (regs_ratio),
      .regs_offset(regs_offset),
      .regs_pre   (regs_pre),
      .regs_post  (regs_post),
      .ref_valid  (ref_valid),
      .sweep_take (sweep_take),
      .ref_words  (ref_words),
      .ref_t      (ref_t),
      .ref_low    (ref_low),
      .ref_high   (ref_high),
      .ref_trial  (ref_trial),
      .ref_beam   (ref_beam),
      .ref_busy   (ref_busy)
  );

  // Channel windows
  mfb_vrb_trig_sweep u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .ref_valid       (ref_valid),
      .sweep_take      (sweep_take),
      .ref_words       (ref_words),
      .ref_t           (ref_t),
      .ref_low         (ref_low),
      .ref_high        (ref_high),
      .ref_trial       (ref_trial),
      .ref_beam        (ref_beam),
      .regs_delay_we   (regs_delay_we),
      .regs_delay_re   (regs_delay_re),
      .regs_delay_addr (regs_delay_addr),
      .regs_delay_wdata(regs_delay_wdata),
      .trig_delay_rdata(trig_delay_rdata),
      .trig_win_valid  (trig_win_valid),
      .rd_win_ready    (rd_win_ready),
      .trig_win_start  (trig_win_start),
      .trig_win_words  (trig_win_words),
      .trig_win_ref    (trig_win_ref),
      .trig_win_beam   (trig_win_beam),
      .trig_win_channel(trig_win_channel),
      .trig_win_frame  (trig_win_frame),
      .trig_win_frames (trig_win_frames),
      .trig_win_cut    (trig_win_cut),
      .trig_win_last   (trig_win_last),
      .sweep_busy      (sweep_busy)
  );

  assign trig_busy = (queue_count != 0) || ref_busy || sweep_busy;

endmodule
