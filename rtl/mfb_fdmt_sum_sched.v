// Block-set scheduler. Every beam keeps its next block, its newest admitted index, the written-
// through index reported by the turn unit, and the blocks of the run before a restart that may
// still be sent. A restart works out how many open sets it drops and adds them to the beam's own
// count of drops owed, which the scan pays off one a visit. The scan visits one beam a clock,
// steps over blocks that cannot be sent, and keeps the oldest ready block (lowest beam on a tie),
// which starts once the scan has seen every beam and the adder is free.
module mfb_fdmt_sum_sched (
    clk,
    rst_n,
    regs_enable,
    regs_beams,
    regs_trials,
    in_new_valid,
    in_new_beam,
    in_new_index,
    in_new_restart,
    in_swap_valid,
    in_swap_index,
    turn_wt_valid,
    turn_wt_beam,
    turn_wt_index,
    turn_restart_valid,
    turn_restart_beam,
    turn_lost_valid,
    turn_lost_beam,
    turn_lost_first,
    turn_lost_last,
    set_ready,
    set_go,
    set_beam,
    set_start,
    set_first,
    sched_abort,
    sched_abort_beam,
    sched_newest,
    sched_written,
    sched_cnt_drop_restart,
    sched_cnt_drop_swap,
    sched_cnt_drop_error
);

  `include "mfb_fdmt_defs.vh"

  localparam BW = FDMT_BEAM_W;
  localparam IW = FDMT_INDEX_W;
  localparam TW = FDMT_BLOCK_W;
  localparam KW = IW - TW;
  localparam EW = ((TW > FDMT_ACTIVE_TRIALS_W) ? TW : FDMT_ACTIVE_TRIALS_W) + 2;
  // Restart markers of a beam in flight between admission and the turn unit's queue. At most
  // every descriptor of the input FIFO, three spectra per tree level and the initialization, the
  // turn unit's row registers, open spectrum and queue of eight, 35 in the large build, so six
  // bits never wrap.
  localparam MW = 6;
  localparam integer LAST_BEAM_ID = FDMT_BEAMS - 1;
  localparam [BW-1:0] LAST_BEAM = LAST_BEAM_ID[BW-1:0];
  localparam [EW-1:0] BLOCK_SIZED = FDMT_BLOCK;
  localparam SLICE = 8;
  localparam SLICES = IW / SLICE;

  // Index arithmetic in slices
  // Compares and carries are formed per 8-bit slice and then chained over the slices. Written
  // as plain operators, the 56- and 64-bit compares and increments of this unit were built as
  // single ripple chains that missed the clock at the timer.
  function index_below;
    input [IW-1:0] left;
    input [IW-1:0] right;
    integer slice;
    reg below;
    begin
      below = 1'b0;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        below = (left[slice*SLICE+:SLICE] < right[slice*SLICE+:SLICE]) ||
            ((left[slice*SLICE+:SLICE] == right[slice*SLICE+:SLICE]) && below);
      end
      index_below = below;
    end
  endfunction

  function [IW:0] index_add;
    input [IW-1:0] left;
    input [IW-1:0] right;
    input carry_in;
    integer slice;
    reg carry;
    reg [SLICE:0] sum_plain;
    reg [SLICE:0] sum_carried;
    reg [IW-1:0] sum;
    begin
      carry = carry_in;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        sum_plain = {1'b0, left[slice*SLICE+:SLICE]} + {1'b0, right[slice*SLICE+:SLICE]};
        sum_carried = {1'b0, left[slice*SLICE+:SLICE]} + {1'b0, right[slice*SLICE+:SLICE]} + 1'b1;
        sum[slice*SLICE+:SLICE] = carry ? sum_carried[SLICE-1:0] : sum_plain[SLICE-1:0];
        carry = carry ? sum_carried[SLICE] : sum_plain[SLICE];
      end
      index_add = {carry, sum};
    end
  endfunction

  function [IW-1:0] wide;
    input [KW-1:0] block;
    begin
      wide = {{TW{1'b0}}, block};
    end
  endfunction

  input wire clk;
  input wire rst_n;

  input wire regs_enable;
  input wire [FDMT_ACTIVE_BEAMS_W-1:0] regs_beams;
  input wire [FDMT_ACTIVE_TRIALS_W-1:0] regs_trials;

  input wire in_new_valid;
  input wire [BW-1:0] in_new_beam;
  input wire [IW-1:0] in_new_index;
  input wire in_new_restart;
  input wire in_swap_valid;
  // The swap boundary is a multiple of T
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [IW-1:0] in_swap_index;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire turn_wt_valid;
  input wire [BW-1:0] turn_wt_beam;
  input wire [IW-1:0] turn_wt_index;
  input wire turn_restart_valid;
  input wire [BW-1:0] turn_restart_beam;
  input wire turn_lost_valid;
  input wire [BW-1:0] turn_lost_beam;
  input wire [IW-1:0] turn_lost_first;
  input wire [IW-1:0] turn_lost_last;

  input wire set_ready;
  output reg set_go;
  output reg [BW-1:0] set_beam;
  output reg [IW-1:0] set_start;
  output reg set_first;

  output reg sched_abort;
  output reg [BW-1:0] sched_abort_beam;
  output wire [FDMT_BEAMS*IW-1:0] sched_newest;
  output wire [FDMT_BEAMS*(IW+1)-1:0] sched_written;
  output reg sched_cnt_drop_restart;
  output reg sched_cnt_drop_swap;
  output reg sched_cnt_drop_error;

  // Span of a block past its start, T + A - 2, registered because ACTIVE changes only while idle
  reg [EW-1:0] span;

  always @(posedge clk) begin
    span <= BLOCK_SIZED + {{(EW - FDMT_ACTIVE_TRIALS_W) {1'b0}}, regs_trials} - {{(EW - 2) {1'b0}}, 2'd2};
  end

  // A - 2, signed, for the restart arithmetic
  reg [EW:0] back;

  always @(posedge clk) begin
    back <= {{(EW + 1 - FDMT_ACTIVE_TRIALS_W) {1'b0}}, regs_trials} - {{(EW - 1) {1'b0}}, 2'd2};
  end

  // Enable restarts every beam
  reg enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= regs_enable;
    end
  end

  wire enable_rise = regs_enable && !enable_q;

  // ------------------------------------------------------------------
  // Restart arithmetic, two clocks behind the admitted spectrum
  // ------------------------------------------------------------------

  wire [IW-1:0] newest_of[0:FDMT_BEAMS-1];
  wire [FDMT_BEAMS-1:0] live_of;

  reg ev_s1;
  reg [BW-1:0] ev_beam_s1;
  reg ev_live_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s1 <= 1'b0;
    end else begin
      ev_s1 <= in_new_valid && in_new_restart;
    end
  end

  // k0 = ceil(r / T); the first block whose span passes p; and one past the last block that
  // starts at or before p
  // With c = A - 2, which is below T, that first block is (p - c) / T, one of p / T - 1, p / T
  // and p / T + 1 chosen by the low bits of p. Each step of p / T is split at bit 32 over the two
  // clocks, the low part and its carry first, because 32-bit sums missed the clock at the timer
  // in the large build.
  localparam HW = IW / 2;
  localparam LW = HW - TW;

  wire [IW-1:0] prev_of_new = newest_of[in_new_beam];
  wire back_negative = back[EW];
  wire [TW-1:0] back_low = back[TW-1:0];

  reg [IW-HW-1:0] ev_index_high_s1;
  reg [IW-HW-1:0] ev_prev_high_s1;
  reg [LW-1:0] ev_prev_mid_s1;
  reg [LW:0] ev_first_low_s1;
  reg [LW:0] ev_data_low_s1;
  reg [LW:0] ev_down_low_s1;
  reg ev_lower_low_s1;
  reg ev_below_span_s1;
  reg ev_keep_up_s1;
  reg ev_keep_down_s1;

  always @(posedge clk) begin
    ev_beam_s1 <= in_new_beam;
    ev_live_s1 <= live_of[in_new_beam] && !enable_rise;
    ev_index_high_s1 <= in_new_index[IW-1:HW];
    ev_prev_high_s1 <= prev_of_new[IW-1:HW];
    ev_prev_mid_s1 <= prev_of_new[HW-1:TW];
    ev_first_low_s1 <= {1'b0, in_new_index[HW-1:TW]} +
        {{LW{1'b0}}, (in_new_index[TW-1:0] != {TW{1'b0}})};
    ev_data_low_s1 <= {1'b0, prev_of_new[HW-1:TW]} + 1'b1;
    ev_down_low_s1 <= {1'b0, prev_of_new[HW-1:TW]} - 1'b1;
    ev_lower_low_s1 <= in_new_index[HW-1:0] <= prev_of_new[HW-1:0];
    ev_below_span_s1 <= prev_of_new < {{(IW - EW) {1'b0}}, span};
    ev_keep_up_s1 <= back_negative && (prev_of_new[TW-1:0] == {TW{1'b1}});
    ev_keep_down_s1 <= !back_negative && (prev_of_new[TW-1:0] < back_low);
  end

  wire [IW-HW-1:0] first_high = ev_index_high_s1 + {{(IW - HW - 1) {1'b0}}, ev_first_low_s1[LW]};
  wire [IW-HW-1:0] data_high = ev_prev_high_s1 + {{(IW - HW - 1) {1'b0}}, ev_data_low_s1[LW]};
  wire [IW-HW-1:0] down_high = ev_prev_high_s1 - {{(IW - HW - 1) {1'b0}}, ev_down_low_s1[LW]};
  wire [KW-1:0] prev_block = {ev_prev_high_s1, ev_prev_mid_s1};
  wire [KW-1:0] data_block = {data_high, ev_data_low_s1[LW-1:0]};
  wire [KW-1:0] down_block = {down_high, ev_down_low_s1[LW-1:0]};
  wire [KW-1:0] keep_block = ev_keep_up_s1 ? data_block : ev_keep_down_s1 ? down_block : prev_block;
  wire index_lower = (ev_index_high_s1 < ev_prev_high_s1) ||
      ((ev_index_high_s1 == ev_prev_high_s1) && ev_lower_low_s1);

  reg ev_s2;
  reg [BW-1:0] ev_beam_s2;
  reg ev_lower_s2;
  reg ev_live_s2;
  reg [KW-1:0] ev_first_k_s2;
  reg [KW-1:0] ev_keep_end_s2;
  reg [KW-1:0] ev_data_end_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s2 <= 1'b0;
    end else begin
      ev_s2 <= ev_s1;
    end
  end

  always @(posedge clk) begin
    ev_beam_s2 <= ev_beam_s1;
    ev_live_s2 <= ev_live_s1;
    ev_lower_s2 <= ev_live_s1 && index_lower;
    ev_first_k_s2 <= {first_high, ev_first_low_s1[LW-1:0]};
    ev_keep_end_s2 <= ev_below_span_s1 ? {KW{1'b0}} : keep_block;
    ev_data_end_s2 <= data_block;
  end

  reg apply_q;
  reg [BW-1:0] apply_beam_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
      apply_beam_q <= {BW{1'b0}};
    end else begin
      apply_q <= ev_s2;
      apply_beam_q <= ev_beam_s2;
    end
  end

  // Drops owed by a restart
  // A restart owes the run's open blocks past those it keeps (end less from) and, when it finds
  // the leftovers of the restart before it, those too (left_end less left_from). The beam's
  // count is paid off one a visit. The differences take two clocks and their sum one.
  wire [KW-1:0] owe_from_of[0:FDMT_BEAMS-1];
  wire [KW-1:0] owe_left_end_of[0:FDMT_BEAMS-1];
  wire [KW-1:0] owe_left_from_of[0:FDMT_BEAMS-1];

  reg owe_valid_a;
  reg [BW-1:0] owe_beam_a;
  reg [KW-1:0] owe_end_a;
  reg [KW-1:0] owe_from_a;
  reg [KW-1:0] owe_left_end_a;
  reg [KW-1:0] owe_left_from_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_valid_a <= 1'b0;
    end else begin
      owe_valid_a <= ev_s2 && ev_live_s2;
    end
  end

  always @(posedge clk) begin
    owe_beam_a <= ev_beam_s2;
    owe_end_a <= ev_data_end_s2;
    owe_from_a <= owe_from_of[ev_beam_s2];
    owe_left_end_a <= owe_left_end_of[ev_beam_s2];
    owe_left_from_a <= owe_left_from_of[ev_beam_s2];
  end

  // Each difference is split over two clocks at the middle of the block number, the lower half
  // first, because one subtract of the whole width missed the clock in the large build. A borrow
  // out of either difference would mean an empty range, so it counts zero.
  localparam OH = KW / 2;

  wire [OH:0] owe_run_low = {1'b0, owe_end_a[OH-1:0]} + {1'b0, ~owe_from_a[OH-1:0]} + 1'b1;
  wire [OH:0] owe_left_low = {1'b0, owe_left_end_a[OH-1:0]} + {1'b0, ~owe_left_from_a[OH-1:0]} + 1'b1;

  reg owe_valid_h;
  reg [BW-1:0] owe_beam_h;
  reg [OH:0] owe_run_low_h;
  reg [OH:0] owe_left_low_h;
  reg [KW-OH-1:0] owe_end_high_h;
  reg [KW-OH-1:0] owe_from_high_h;
  reg [KW-OH-1:0] owe_left_end_high_h;
  reg [KW-OH-1:0] owe_left_from_high_h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_valid_h <= 1'b0;
    end else begin
      owe_valid_h <= owe_valid_a;
    end
  end

  always @(posedge clk) begin
    owe_beam_h <= owe_beam_a;
    owe_run_low_h <= owe_run_low;
    owe_left_low_h <= owe_left_low;
    owe_end_high_h <= owe_end_a[KW-1:OH];
    owe_from_high_h <= owe_from_a[KW-1:OH];
    owe_left_end_high_h <= owe_left_end_a[KW-1:OH];
    owe_left_from_high_h <= owe_left_from_a[KW-1:OH];
  end

  wire [KW-OH:0] owe_run_high = {1'b0, owe_end_high_h} + {1'b0, ~owe_from_high_h} +
      {{(KW - OH) {1'b0}}, owe_run_low_h[OH]};
  wire [KW-OH:0] owe_left_high = {1'b0, owe_left_end_high_h} + {1'b0, ~owe_left_from_high_h} +
      {{(KW - OH) {1'b0}}, owe_left_low_h[OH]};

  reg owe_valid_b;
  reg [BW-1:0] owe_beam_b;
  reg [KW-1:0] owe_run_b;
  reg [KW-1:0] owe_left_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_valid_b <= 1'b0;
    end else begin
      owe_valid_b <= owe_valid_h;
    end
  end

  always @(posedge clk) begin
    owe_beam_b <= owe_beam_h;
    owe_run_b <= owe_run_high[KW-OH] ? {owe_run_high[KW-OH-1:0], owe_run_low_h[OH-1:0]} : {KW{1'b0}};
    owe_left_b <= owe_left_high[KW-OH] ? {owe_left_high[KW-OH-1:0], owe_left_low_h[OH-1:0]} : {KW{1'b0}};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [IW:0] owe_total = index_add(wide(owe_run_b), wide(owe_left_b), 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */

  reg owe_valid_c;
  reg [BW-1:0] owe_beam_c;
  reg [KW-1:0] owe_amount_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_valid_c <= 1'b0;
    end else begin
      owe_valid_c <= owe_valid_b;
    end
  end

  always @(posedge clk) begin
    owe_beam_c   <= owe_beam_b;
    owe_amount_c <= owe_total[KW-1:0];
  end

  // ------------------------------------------------------------------
  // Scan
  // ------------------------------------------------------------------

  reg [BW-1:0] scan;
  wire scan_wrap = scan == LAST_BEAM;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan <= {BW{1'b0}};
    end else begin
      scan <= scan_wrap ? {BW{1'b0}} : scan + 1'b1;
    end
  end

  wire [KW-1:0] next_k_of[0:FDMT_BEAMS-1];
  wire [FDMT_BEAMS-1:0] ready_of;
  wire [FDMT_BEAMS-1:0] drop_phase_of;
  wire [FDMT_BEAMS-1:0] first_of;
  wire [FDMT_BEAMS-1:0] clear_of;

  reg best_valid;
  reg [BW-1:0] best_beam;
  reg [KW-1:0] best_k;
  reg sweep_done;
  reg [FDMT_BEAMS-1:0] touched;

  wire scan_active = {{(FDMT_ACTIVE_BEAMS_W - BW) {1'b0}}, scan} < regs_beams;
  wire set_now = sweep_done && best_valid && set_ready && regs_enable && !touched[best_beam] &&
      !(ev_s2 && ev_beam_s2 == best_beam);
  wire visit = scan_active && !(ev_s2 && ev_beam_s2 == scan) && !(apply_q && apply_beam_q == scan) &&
      !(set_now && best_beam == scan);
  wire candidate = visit && ready_of[scan] && !drop_phase_of[scan] && clear_of[scan];
  wire candidate_better = !best_valid || sweep_done || index_below(
      wide(next_k_of[scan]), wide(best_k)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
      best_beam <= {BW{1'b0}};
      best_k <= {KW{1'b0}};
      sweep_done <= 1'b0;
      touched <= {FDMT_BEAMS{1'b0}};
    end else begin
      sweep_done <= scan_wrap;
      if (candidate && candidate_better) begin
        best_valid <= 1'b1;
        best_beam <= scan;
        best_k <= next_k_of[scan];
      end else if (sweep_done) begin
        best_valid <= 1'b0;
      end
      if (sweep_done) begin
        touched <= ev_s2 ? ({{(FDMT_BEAMS - 1) {1'b0}}, 1'b1} << ev_beam_s2) : {FDMT_BEAMS{1'b0}};
      end else if (ev_s2) begin
        touched[ev_beam_s2] <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_go <= 1'b0;
      set_beam <= {BW{1'b0}};
      set_start <= {IW{1'b0}};
      set_first <= 1'b0;
    end else begin
      set_go <= set_now;
      if (set_now) begin
        set_beam  <= best_beam;
        set_start <= {best_k, {TW{1'b0}}};
        set_first <= first_of[best_beam];
      end
    end
  end

  // ------------------------------------------------------------------
  // Beams
  // ------------------------------------------------------------------

  // Events of the turn unit, two clocks late
  // The turn unit drives its events from queue reads, and the span is taken off an index on its
  // way into a beam's state, so we register them first and take the span off the low half in the
  // second clock. Every event is delayed by the same two clocks, which keeps their order, and a
  // written-through index is only seen later.
  reg wt_valid_in;
  reg [BW-1:0] wt_beam_in;
  reg [IW-1:0] wt_index_in;
  reg restart_valid_in;
  reg [BW-1:0] restart_beam_in;
  reg lost_valid_in;
  reg [BW-1:0] lost_beam_in;
  reg [IW-1:0] lost_first_in;
  reg [IW-1:0] lost_last_in;
  reg enable_rise_in;

  reg wt_valid_q;
  reg [BW-1:0] wt_beam_q;
  reg [IW-1:0] wt_index_q;
  reg [HW:0] wt_low_q;
  reg restart_valid_q;
  reg [BW-1:0] restart_beam_q;
  reg lost_valid_q;
  reg [BW-1:0] lost_beam_q;
  reg [IW-1:0] lost_first_q;
  reg [HW:0] lost_first_low_q;
  reg [IW-1:0] lost_last_q;
  reg enable_rise_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wt_valid_in <= 1'b0;
      restart_valid_in <= 1'b0;
      lost_valid_in <= 1'b0;
      enable_rise_in <= 1'b0;
      wt_valid_q <= 1'b0;
      restart_valid_q <= 1'b0;
      lost_valid_q <= 1'b0;
      enable_rise_q <= 1'b0;
    end else begin
      wt_valid_in <= turn_wt_valid;
      restart_valid_in <= turn_restart_valid;
      lost_valid_in <= turn_lost_valid;
      enable_rise_in <= enable_rise;
      wt_valid_q <= wt_valid_in;
      restart_valid_q <= restart_valid_in;
      lost_valid_q <= lost_valid_in;
      enable_rise_q <= enable_rise_in;
    end
  end

  always @(posedge clk) begin
    wt_beam_in <= turn_wt_beam;
    wt_index_in <= turn_wt_index;
    restart_beam_in <= turn_restart_beam;
    lost_beam_in <= turn_lost_beam;
    lost_first_in <= turn_lost_first;
    lost_last_in <= turn_lost_last;
    wt_beam_q <= wt_beam_in;
    wt_index_q <= wt_index_in;
    wt_low_q <= {1'b0, wt_index_in[HW-1:0]} - {{(HW + 1 - EW) {1'b0}}, span};
    restart_beam_q <= restart_beam_in;
    lost_beam_q <= lost_beam_in;
    lost_first_q <= lost_first_in;
    lost_first_low_q <= {1'b0, lost_first_in[HW-1:0]} - {{(HW + 1 - EW) {1'b0}}, span};
    lost_last_q <= lost_last_in;
  end

  // Index less the span, with the borrow on top
  wire [IW-HW:0] wt_high = {1'b0, wt_index_q[IW-1:HW]} - {{(IW - HW) {1'b0}}, wt_low_q[HW]};
  wire [IW-HW:0] lost_first_high = {1'b0, lost_first_q[IW-1:HW]} -
      {{(IW - HW) {1'b0}}, lost_first_low_q[HW]};
  wire [IW:0] wt_reach = {wt_high, wt_low_q[HW-1:0]};
  wire [IW:0] lost_first_reach = {lost_first_high, lost_first_low_q[HW-1:0]};

  reg [FDMT_BEAMS-1:0] drop_restart_of;
  reg [FDMT_BEAMS-1:0] drop_swap_of;
  reg [FDMT_BEAMS-1:0] drop_error_of;

  // The block before a mask swap's boundary
  // A swap is recorded a clock late, with the enable's rise, so that the block number is
  // stepped back from a flop and not across the input unit's boundary
  reg swap_valid_q;
  reg [KW-1:0] swap_block_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_valid_q <= 1'b0;
    end else begin
      swap_valid_q <= in_swap_valid;
    end
  end

  always @(posedge clk) begin
    swap_block_q <= in_swap_index[IW-1:TW];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [IW:0] swap_k_down = index_add(wide(swap_block_q), {IW{1'b1}}, 1'b0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KW-1:0] swap_k = swap_k_down[KW-1:0];
  reg [FDMT_BEAMS-1:0] abort_of;

  genvar beam;
  generate
    for (beam = 0; beam < FDMT_BEAMS; beam = beam + 1) begin : g_beam
      localparam [BW-1:0] BEAM_ID = beam;

      reg live;
      reg [IW-1:0] newest;
      reg [MW-1:0] marks;
      reg written_valid;
      reg [IW-1:0] written;
      // written less the span, with the borrow on top
      reg [IW:0] written_reach;
      reg [KW-1:0] next_k;
      reg first_pending;
      // A restart's leftovers: blocks below keep_end may still go out, and the scan then goes on
      // at the new run's first block
      reg left_valid;
      reg [KW-1:0] keep_end;
      reg [KW-1:0] first_k;
      reg [KW-1:0] owed;
      reg lost_valid;
      reg [IW-1:0] lost_first;
      reg [IW:0] lost_reach;
      reg [IW-1:0] lost_last;
      // Swap blocks still ahead, two at most since a swap needs the one before it to be done
      reg [1:0] swap_valid;
      reg [KW-1:0] swap_block[0:1];

      // Flags from the state of the clock before
      reg ready_q;
      reg lost_hit_q;
      reg lost_passed_q;
      reg [1:0] swap_hit_q;
      reg [1:0] swap_passed_q;

      // A block's end is next_start plus the span, so the written-through index and the lost
      // range carry the span already, and no sum sits on the path from next_k into the flags
      wire [IW-1:0] next_start = {next_k, {TW{1'b0}}};
      wire written_covers = written_valid && !written_reach[IW] && !index_below(
          written_reach[IW-1:0], next_start
      );
      wire before_keep_end = index_below(wide(next_k), wide(keep_end));
      /* verilator lint_off UNUSEDSIGNAL */
      wire [IW:0] next_k_up = index_add(wide(next_k), {IW{1'b0}}, 1'b1);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [KW-1:0] next_k_plus = next_k_up[KW-1:0];
      wire keep_ready = (marks == {MW{1'b0}}) ||
          ((marks == {{(MW - 1) {1'b0}}, 1'b1}) && written_covers);
      wire own_ready = (marks == {MW{1'b0}}) && written_covers;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ready_q <= 1'b0;
          lost_hit_q <= 1'b0;
          lost_passed_q <= 1'b0;
          swap_hit_q <= 2'b00;
          swap_passed_q <= 2'b00;
        end else begin
          ready_q <= live && (left_valid ? (before_keep_end && keep_ready) : own_ready);
          lost_hit_q <= lost_valid && !index_below(
              lost_last, next_start
          ) && (lost_reach[IW] || !index_below(
              next_start, lost_reach[IW-1:0]
          ));
          lost_passed_q <= lost_valid && index_below(lost_last, next_start);
          swap_hit_q <= swap_valid & {next_k == swap_block[1], next_k == swap_block[0]};
          swap_passed_q <= swap_valid & {index_below(
              wide(swap_block[1]), wide(next_k)
          ), index_below(
              wide(swap_block[0]), wide(next_k)
          )};
        end
      end

      wire drop_phase = left_valid && !before_keep_end;
      assign next_k_of[beam] = next_k;
      assign ready_of[beam] = ready_q;
      assign drop_phase_of[beam] = drop_phase;
      assign first_of[beam] = first_pending;
      assign clear_of[beam] = (swap_hit_q == 2'b00) && !lost_hit_q;
      assign newest_of[beam] = newest;
      assign live_of[beam] = live;
      assign sched_newest[beam*IW+:IW] = newest;
      assign sched_written[beam*(IW+1)+:IW+1] = {written_valid, written};

      wire new_here = in_new_valid && (in_new_beam == BEAM_ID);
      wire apply_here = ev_s2 && (ev_beam_s2 == BEAM_ID);
      wire visit_here = visit && (scan == BEAM_ID);
      wire sent_here = set_now && (best_beam == BEAM_ID);
      wire mark_here = restart_valid_q && (restart_beam_q == BEAM_ID);
      wire wt_here = wt_valid_q && (wt_beam_q == BEAM_ID);
      wire lost_here = lost_valid_q && (lost_beam_q == BEAM_ID);
      // A restart that finds leftovers not yet started drops them as well. Once they have all
      // started, the run to count from is the one after them, which has sent nothing.
      wire stacked = left_valid && before_keep_end;
      wire [KW-1:0] run_next = left_valid ? first_k : next_k;
      wire keep_more = index_below(wide(run_next), wide(ev_keep_end_s2));
      wire keeps = !stacked && !ev_lower_s2 && keep_more;
      assign owe_from_of[beam] = keeps ? ev_keep_end_s2 : run_next;
      assign owe_left_end_of[beam] = stacked ? keep_end : {KW{1'b0}};
      assign owe_left_from_of[beam] = stacked ? next_k : {KW{1'b0}};

      wire add_here = owe_valid_c && (owe_beam_c == BEAM_ID);
      wire owing = owed != {KW{1'b0}};
      wire pay = visit_here && owing && !add_here;
      // Both sums are formed ahead so that the visit only picks one
      /* verilator lint_off UNUSEDSIGNAL */
      wire [IW:0] owed_more = index_add(wide(owed), wide(owe_amount_c), 1'b0);
      wire [IW:0] owed_less = index_add(wide(owed), {IW{1'b1}}, 1'b0);
      /* verilator lint_on UNUSEDSIGNAL */
      wire visit_drop = visit_here && drop_phase;
      wire visit_ready = visit_here && !drop_phase && ready_q;
      wire visit_swap = visit_ready && (swap_hit_q != 2'b00);
      wire visit_lost = visit_ready && !visit_swap && lost_hit_q;

      always @(*) begin
        drop_restart_of[beam] = pay;
        drop_swap_of[beam] = visit_swap;
        drop_error_of[beam] = visit_lost;
        abort_of[beam] = apply_here && (ev_lower_s2 || stacked);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live <= 1'b0;
          newest <= {IW{1'b0}};
          marks <= {MW{1'b0}};
          written_valid <= 1'b0;
          written <= {IW{1'b0}};
          written_reach <= {(IW + 1) {1'b0}};
          next_k <= {KW{1'b0}};
          first_pending <= 1'b0;
          left_valid <= 1'b0;
          keep_end <= {KW{1'b0}};
          first_k <= {KW{1'b0}};
          owed <= {KW{1'b0}};
          lost_valid <= 1'b0;
          lost_first <= {IW{1'b0}};
          lost_reach <= {(IW + 1) {1'b0}};
          lost_last <= {IW{1'b0}};
          swap_valid <= 2'b00;
          swap_block[0] <= {KW{1'b0}};
          swap_block[1] <= {KW{1'b0}};
        end else begin
          if (new_here) begin
            newest <= in_new_index;
          end

          // Markers and written-through updates from the turn unit
          if (apply_here) begin
            marks <= marks + 1'b1 - {{(MW - 1) {1'b0}}, mark_here};
          end else if (mark_here && (marks != {MW{1'b0}})) begin
            marks <= marks - 1'b1;
          end
          if (wt_here) begin
            written_valid <= 1'b1;
            written <= wt_index_q;
            written_reach <= wt_reach;
          end else if (mark_here || enable_rise_q) begin
            written_valid <= 1'b0;
          end
          // The lost range empties at a restart to a lower index, and once a block set above it is
          // ready
          if (lost_here) begin
            if (!lost_valid || index_below(lost_first_q, lost_first)) begin
              lost_first <= lost_first_q;
              lost_reach <= lost_first_reach;
            end
            if (!lost_valid || index_below(lost_last, lost_last_q)) begin
              lost_last <= lost_last_q;
            end
            lost_valid <= 1'b1;
          end else if (enable_rise_q || (apply_here && ev_lower_s2) ||
                       (visit_ready && !visit_swap && lost_passed_q)) begin
            lost_valid <= 1'b0;
          end

          if (enable_rise_in) begin
            swap_valid <= 2'b00;
          end else if (swap_valid_q) begin
            if (!swap_valid[0]) begin
              swap_valid[0] <= 1'b1;
              swap_block[0] <= swap_k;
            end else begin
              swap_valid[1] <= 1'b1;
              swap_block[1] <= swap_k;
            end
          end else if (visit_here && !drop_phase) begin
            swap_valid <= swap_valid & ~(visit_swap ? swap_hit_q : swap_passed_q);
          end

          if (enable_rise) begin
            owed <= {KW{1'b0}};
          end else if (add_here) begin
            owed <= owed_more[KW-1:0];
          end else if (pay) begin
            owed <= owed_less[KW-1:0];
          end

          if (enable_rise) begin
            live <= 1'b0;
            left_valid <= 1'b0;
            first_pending <= 1'b0;
          end else if (apply_here) begin
            live <= 1'b1;
            first_k <= ev_first_k_s2;
            if (ev_live_s2 && keeps) begin
              // Complete sets of the run stay ahead of the new one
              left_valid <= 1'b1;
              keep_end <= ev_keep_end_s2;
              next_k <= run_next;
              if (left_valid) begin
                first_pending <= 1'b1;
              end
            end else begin
              left_valid <= 1'b0;
              next_k <= ev_first_k_s2;
              first_pending <= 1'b1;
            end
          end else if (visit_drop) begin
            left_valid <= 1'b0;
            next_k <= first_k;
            first_pending <= 1'b1;
          end else if (visit_swap || visit_lost || sent_here) begin
            next_k <= next_k_plus;
            first_pending <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_abort <= 1'b0;
      sched_abort_beam <= {BW{1'b0}};
      sched_cnt_drop_restart <= 1'b0;
      sched_cnt_drop_swap <= 1'b0;
      sched_cnt_drop_error <= 1'b0;
    end else begin
      sched_abort <= |abort_of;
      sched_abort_beam <= ev_beam_s2;
      sched_cnt_drop_restart <= |drop_restart_of;
      sched_cnt_drop_swap <= |drop_swap_of;
      sched_cnt_drop_error <= |drop_error_of;
    end
  end

endmodule
