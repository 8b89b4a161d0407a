// Trial sequencer of the second stage. While a trial is summed, a walker works out the next trial's
// row and offset for every sub-band, and the next trial starts at once if every sub-band's window
// for it is in its cache buffer. Each clock the adder has room, every sub-band reads the sample at
// its offset plus the time within the block. Before a trial starts we check the block set's drop
// causes (disable, a restart, a read error, an overtaken window), and a dropped set or a finished
// one waits for its reads to land before the buffers are cleared.
module mfb_fdmt_sum_trial (
    clk,
    rst_n,
    regs_enable,
    regs_trials,
    set_go,
    set_beam,
    set_start,
    set_first,
    set_ready,
    sched_abort,
    sched_abort_beam,
    trial_subband,
    trial_row_ratio,
    trial_offset_ratio,
    buf_done,
    buf_error,
    buf_overtaken,
    buf_zero,
    buf_start,
    buf_beats,
    buf_release,
    buf_clear,
    fetch_stop,
    fetch_idle,
    read_valid,
    read_buf,
    read_addr,
    read_lane,
    read_keep,
    read_first,
    read_last,
    read_trial,
    add_room,
    add_empty,
    add_cut,
    trial_cut_next,
    blk_beam,
    blk_index,
    blk_restart,
    trial_active_next,
    trial_cnt_sets,
    trial_cnt_drop_restart,
    trial_cnt_drop_overtake,
    trial_cnt_drop_error,
    trial_cnt_drop_disable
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
  localparam DW = FDMT_ACTIVE_TRIALS_W;
  localparam OFFSET_W = FDMT_TRIAL_W + 1;
  localparam POSW = ((TW > OFFSET_W) ? TW : OFFSET_W) + 1;
  localparam WBW = POSW - 3;
  localparam PRODUCT_W = DW + QW;
  localparam [PRODUCT_W-1:0] HALF = FDMT_Q16_HALF;
  localparam integer LAST_SAMPLE_ID = FDMT_BLOCK - 1;
  localparam [TW-1:0] LAST_SAMPLE = LAST_SAMPLE_ID[TW-1:0];
  localparam integer LAST_SUBBAND_ID = S - 1;
  localparam [SW-1:0] LAST_SUBBAND = LAST_SUBBAND_ID[SW-1:0];

  localparam [1:0] SET_IDLE = 2'd0;
  localparam [1:0] SET_WAIT = 2'd1;
  localparam [1:0] SET_RUN = 2'd2;
  localparam [1:0] SET_END = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire regs_enable;
  input wire [DW-1:0] regs_trials;

  input wire set_go;
  input wire [BW-1:0] set_beam;
  input wire [IW-1:0] set_start;
  input wire set_first;
  output wire set_ready;
  input wire sched_abort;
  input wire [BW-1:0] sched_abort_beam;

  output wire [SW-1:0] trial_subband;
  input wire [QW-1:0] trial_row_ratio;
  input wire [QW-1:0] trial_offset_ratio;

  input wire [BUFS-1:0] buf_done;
  input wire [BUFS-1:0] buf_error;
  input wire [BUFS-1:0] buf_overtaken;
  input wire [BUFS-1:0] buf_zero;
  input wire [BUFS*WBW-1:0] buf_start;
  input wire [BUFS*CW-1:0] buf_beats;
  output reg [BUFS-1:0] buf_release;
  output reg buf_clear;
  output wire fetch_stop;
  input wire fetch_idle;

  output wire read_valid;
  output wire [S-1:0] read_buf;
  output wire [S*AW-1:0] read_addr;
  output wire [S*3-1:0] read_lane;
  output wire [S-1:0] read_keep;
  output wire read_first;
  output wire read_last;
  output wire [DW-1:0] read_trial;
  input wire add_room;
  input wire add_empty;
  input wire add_cut;
  output wire trial_cut_next;

  output reg [BW-1:0] blk_beam;
  output reg [IW-1:0] blk_index;
  output reg blk_restart;
  output wire trial_active_next;

  output reg trial_cnt_sets;
  output reg trial_cnt_drop_restart;
  output reg trial_cnt_drop_overtake;
  output reg trial_cnt_drop_error;
  output reg trial_cnt_drop_disable;

  reg [1:0] phase;
  reg [DW-1:0] trial;
  reg [TW-1:0] sample;
  reg abort_pending;
  reg end_early;
  reg end_error;
  reg end_overtaken;
  reg end_disable;

  assign set_ready  = (phase == SET_IDLE) && add_empty;
  // A restart to a lower index stops the fetches at once, because the new run will write the rows
  // again long before the set would have read them
  assign fetch_stop = (phase == SET_END) || ((phase != SET_IDLE) && abort_pending);
  wire trial_active = phase != SET_IDLE;

  // A disable or a restart to a lower index also cuts the set at the next block the output has not
  // begun, even if its samples are already summed. The adder takes the cut a clock ahead, with
  // the enable as it is now. A set ends only with the adder empty, so the end needs no look-ahead.
  wire abort_next = !set_go && (abort_pending ||
      (sched_abort && (sched_abort_beam == blk_beam) && (phase != SET_IDLE)));
  assign trial_cut_next = (trial_active || set_go) && (!regs_enable || abort_next);

  // ------------------------------------------------------------------
  // Next trial's rows and offsets
  // ------------------------------------------------------------------

  reg [NW-1:0] row_now[0:S-1];
  reg [NW-1:0] row_next[0:S-1];
  reg [OFFSET_W-1:0] offset_next[0:S-1];
  reg [S-1:0] switch_next;

  reg walk_busy;
  reg [SW-1:0] walk_subband;
  reg walk_s1;
  reg [SW-1:0] walk_subband_s1;
  reg [QW-1:0] row_ratio_s1;
  reg [QW-1:0] offset_ratio_s1;
  reg walk_s2;
  reg [SW-1:0] walk_subband_s2;
  // Rows and offsets keep the integer part of their products, below the trial count
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PRODUCT_W-1:0] row_product_s2;
  reg [PRODUCT_W-1:0] offset_product_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_start;

  assign trial_subband = walk_subband;
  wire prep_done = !walk_busy && !walk_s1 && !walk_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_subband <= {SW{1'b0}};
      walk_s1 <= 1'b0;
      walk_s2 <= 1'b0;
    end else begin
      if (walk_start) begin
        walk_busy <= 1'b1;
        walk_subband <= {SW{1'b0}};
      end else if (walk_busy) begin
        walk_busy <= walk_subband != LAST_SUBBAND;
        walk_subband <= walk_subband + 1'b1;
      end
      walk_s1 <= walk_busy;
      walk_s2 <= walk_s1;
    end
  end

  // The sub-band's ratios are registered before the products, to keep the plan table's read
  // out of the multiply's clock
  always @(posedge clk) begin
    walk_subband_s1 <= walk_subband;
    row_ratio_s1 <= trial_row_ratio;
    offset_ratio_s1 <= trial_offset_ratio;
    walk_subband_s2 <= walk_subband_s1;
    row_product_s2 <= trial * row_ratio_s1 + HALF;
    offset_product_s2 <= trial * offset_ratio_s1 + HALF;
    if (walk_s2) begin
      row_next[walk_subband_s2] <= row_product_s2[16+:NW];
      offset_next[walk_subband_s2] <= offset_product_s2[16+:OFFSET_W];
      switch_next[walk_subband_s2] <= (trial == {DW{1'b0}}) ||
          (row_product_s2[16+:NW] != row_now[walk_subband_s2]);
    end
  end

  // ------------------------------------------------------------------
  // Buffers of the next trial
  // ------------------------------------------------------------------

  reg [S-1:0] buf_now;
  reg [OFFSET_W-1:0] offset_now[0:S-1];
  reg [WBW-1:0] start_now[0:S-1];
  reg [CW-1:0] beats_now[0:S-1];
  reg [S-1:0] zero_now;

  reg [S-1:0] use_buf;
  reg [S-1:0] use_done;
  reg [S-1:0] use_error;
  reg [S-1:0] use_overtaken;
  integer subband;

  always @(*) begin
    for (subband = 0; subband < S; subband = subband + 1) begin
      use_buf[subband] = buf_now[subband] ^ switch_next[subband];
      use_done[subband] = buf_done[2*subband+use_buf[subband]];
      use_error[subband] = buf_error[2*subband+use_buf[subband]];
      use_overtaken[subband] = buf_overtaken[2*subband+use_buf[subband]];
    end
  end

  wire all_done = &use_done;
  wire any_error = |use_error;
  wire any_overtaken = |use_overtaken;
  wire trials_left = trial != regs_trials;

  // A trial boundary: after the last sample of a trial, or while waiting
  wire last_issue = (phase == SET_RUN) && add_room && (sample == LAST_SAMPLE);
  wire at_boundary = (phase == SET_WAIT) || last_issue;
  wire drop_disable = !regs_enable;
  wire drop_restart = abort_pending;
  wire drop_cause = trials_left && (drop_disable || drop_restart);
  // Windows of the next trial are tested once every one is in
  wire window_drop = trials_left && prep_done && all_done && (any_error || any_overtaken);
  wire set_end = at_boundary && (!trials_left || drop_cause || window_drop);
  wire trial_go = at_boundary && trials_left && !drop_cause && prep_done && all_done &&
      !any_error && !any_overtaken;

  assign walk_start = set_go || (trial_go && (trial + 1'b1 != regs_trials));

  assign trial_active_next = (phase == SET_IDLE) ? set_go :
      !((phase == SET_END) && fetch_idle && add_empty && !buf_clear);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= SET_IDLE;
      trial <= {DW{1'b0}};
      sample <= {TW{1'b0}};
      abort_pending <= 1'b0;
      end_early <= 1'b0;
      end_error <= 1'b0;
      end_overtaken <= 1'b0;
      end_disable <= 1'b0;
      buf_now <= {S{1'b1}};
      buf_release <= {BUFS{1'b0}};
      buf_clear <= 1'b0;
      trial_cnt_sets <= 1'b0;
      trial_cnt_drop_restart <= 1'b0;
      trial_cnt_drop_overtake <= 1'b0;
      trial_cnt_drop_error <= 1'b0;
      trial_cnt_drop_disable <= 1'b0;
    end else begin
      buf_release <= {BUFS{1'b0}};
      buf_clear <= 1'b0;
      trial_cnt_sets <= 1'b0;
      trial_cnt_drop_restart <= 1'b0;
      trial_cnt_drop_overtake <= 1'b0;
      trial_cnt_drop_error <= 1'b0;
      trial_cnt_drop_disable <= 1'b0;

      if (set_go) begin
        abort_pending <= 1'b0;
      end else if (sched_abort && (sched_abort_beam == blk_beam) && (phase != SET_IDLE)) begin
        abort_pending <= 1'b1;
      end

      if ((phase == SET_RUN) && add_room) begin
        sample <= sample + 1'b1;
      end

      case (phase)
        SET_IDLE: begin
          if (set_go) begin
            phase <= SET_WAIT;
            trial <= {DW{1'b0}};
            sample <= {TW{1'b0}};
            buf_now <= {S{1'b1}};
            end_early <= 1'b0;
            end_error <= 1'b0;
            end_overtaken <= 1'b0;
            end_disable <= 1'b0;
          end
        end
        SET_WAIT, SET_RUN: begin
          if (set_end) begin
            phase <= SET_END;
            end_early <= trials_left;
            end_disable <= drop_cause && drop_disable;
            end_error <= !drop_cause && window_drop && any_error;
            end_overtaken <= !drop_cause && window_drop && !any_error;
          end else if (trial_go) begin
            phase   <= SET_RUN;
            trial   <= trial + 1'b1;
            buf_now <= use_buf;
            for (subband = 0; subband < S; subband = subband + 1) begin
              if (switch_next[subband] && (trial != {DW{1'b0}})) begin
                buf_release[2*subband+buf_now[subband]] <= 1'b1;
              end
            end
          end else if (last_issue) begin
            phase <= SET_WAIT;
          end
        end
        default: begin
          // The set ends once its reads have landed and the output has taken or cut its samples
          if (fetch_idle && add_empty && !buf_clear) begin
            phase <= SET_IDLE;
            buf_clear <= 1'b1;
            trial_cnt_sets <= !end_early && !add_cut;
            trial_cnt_drop_error <= end_early && end_error;
            trial_cnt_drop_overtake <= end_early && end_overtaken;
            trial_cnt_drop_disable <= end_early ? end_disable : (add_cut && !regs_enable);
            trial_cnt_drop_restart <= end_early ? !end_disable && !end_error && !end_overtaken :
                (add_cut && regs_enable);
          end
        end
      endcase
    end
  end

  // The current trial's windows
  reg [DW-1:0] trial_now;

  always @(posedge clk) begin
    if (set_go) begin
      blk_beam <= set_beam;
      blk_index <= set_start;
      blk_restart <= set_first;
    end
    if (trial_go) begin
      trial_now <= trial;
      for (subband = 0; subband < S; subband = subband + 1) begin
        row_now[subband] <= row_next[subband];
        offset_now[subband] <= offset_next[subband];
        start_now[subband] <= buf_start[(2*subband+use_buf[subband])*WBW+:WBW];
        beats_now[subband] <= buf_beats[(2*subband+use_buf[subband])*CW+:CW];
        zero_now[subband] <= buf_zero[2*subband+use_buf[subband]];
      end
    end
  end

  // ------------------------------------------------------------------
  // Reads
  // ------------------------------------------------------------------

  assign read_valid = (phase == SET_RUN) && add_room;
  assign read_buf   = buf_now;
  assign read_first = sample == {TW{1'b0}};
  assign read_last  = sample == LAST_SAMPLE;
  assign read_trial = trial_now;

  genvar lane;
  generate
    for (lane = 0; lane < S; lane = lane + 1) begin : g_read
      // Sample position within the block set, its beat, and the beat within the window
      wire [POSW-1:0] position = {{(POSW - OFFSET_W) {1'b0}}, offset_now[lane]} +
          {{(POSW - TW) {1'b0}}, sample};
      wire [WBW-1:0] beat = position[POSW-1:3];
      wire [WBW-1:0] beat_in_window = beat - start_now[lane];
      wire in_window = (beat >= start_now[lane]) &&
          ({1'b0, beat_in_window} < {{(WBW + 1 - CW) {1'b0}}, beats_now[lane]});

      assign read_addr[lane*AW+:AW] = beat_in_window[AW-1:0];
      assign read_lane[lane*3+:3] = position[2:0];
      assign read_keep[lane] = in_window && !zero_now[lane];
    end
  endgenerate

endmodule
