// Per-beam friends-of-friends clustering
//
// Event bundles from the time unit queue in a 64-entry FIFO and are taken apart into series
// start, candidate and series end steps. Candidates go to the cluster table, ends of trials and
// of block sets sweep it, and swept entries drain one per clock either to the carry store, when
// they may still grow in the beam's next block set, or out to top-K as candidate records. Each block set ends with a list-header template, and a flush reports every
// carried entry.
module mfb_clus (
    clk,
    rst_n,
    regs_thr_bank0,
    regs_thr_bank1,
    regs_flush,
    time_ev_valid,
    time_ev_data,
    clus_fifo_free,
    clus_out_valid,
    clus_out_ready,
    clus_out_rec,
    clus_out_end,
    clus_flush_done,
    clus_cnt_early,
    clus_cnt_carry_full,
    clus_cnt_forced,
    clus_idle
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  input wire clk;
  input wire rst_n;
  // Only the link length of each threshold bank is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MFB_THR_W-1:0] regs_thr_bank0;
  input wire [MFB_THR_W-1:0] regs_thr_bank1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire regs_flush;
  input wire time_ev_valid;
  input wire [MFB_EV_W-1:0] time_ev_data;
  output wire [6:0] clus_fifo_free;
  output reg clus_out_valid;
  input wire clus_out_ready;
  output reg [MFB_REC_W-1:0] clus_out_rec;
  output reg clus_out_end;
  output reg clus_flush_done;
  output reg clus_cnt_early;
  output reg clus_cnt_carry_full;
  output reg clus_cnt_forced;
  output reg clus_idle;

  localparam DW = MFB_ENTRY_WINDOW_LSB;
  localparam TW = MFB_CLUS_TIME_W;
  localparam BEAM_ADDR_W = (MFB_BEAMS > 1) ? $clog2(MFB_BEAMS) : 1;
  localparam CARRY_ADDR_W = BEAM_ADDR_W + MFB_OPEN_W;
  localparam CARRY_DEPTH = MFB_BEAMS * MFB_CARRY;
  localparam CW = MFB_CARRY_COUNT_W;
  localparam HORIZON_W = MFB_LINK_W + 2;

  // sequencer states
  localparam [2:0] ST_RUN = 3'd0;
  localparam [2:0] ST_CLOSE_SWEEP = 3'd1;
  localparam [2:0] ST_CLOSE_WAIT = 3'd2;
  localparam [2:0] ST_HEADER = 3'd3;
  localparam [2:0] ST_OPEN = 3'd4;
  localparam [2:0] ST_FLUSH_SCAN = 3'd5;
  localparam [2:0] ST_TRACE = 3'd6;
  localparam [2:0] ST_COPY = 3'd7;

  // drain actions
  localparam [1:0] ACT_CLOSE = 2'd0;
  localparam [1:0] ACT_FORCED = 2'd1;
  localparam [1:0] ACT_CARRY = 2'd2;

  // Candidate FIFO
  wire head_valid;
  wire head_pop;
  wire [MFB_EV_W-1:0] head;
  wire fifo_empty;
  wire fifo_empty_next;

  mfb_clus_fifo u_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_in_valid  (time_ev_valid),
      .fifo_in_data   (time_ev_data),
      .fifo_out_valid (head_valid),
      .fifo_out_ready (head_pop),
      .fifo_out_data  (head),
      .fifo_free      (clus_fifo_free),
      .fifo_empty     (fifo_empty),
      .fifo_empty_next(fifo_empty_next)
  );

  // bundle fields
  wire [MFB_DESC_W-1:0] head_desc = head[MFB_EV_DESC_LSB+:MFB_DESC_W];
  wire [MFB_BEAM_W-1:0] desc_beam = head_desc[MFB_DESC_BEAM_LSB+:MFB_BEAM_W];
  wire [MFB_TRIAL_W-1:0] desc_trial = head_desc[MFB_DESC_TRIAL_LSB+:MFB_TRIAL_W];
  wire [MFB_INDEX_W-1:0] desc_index = head_desc[MFB_DESC_INDEX_LSB+:MFB_INDEX_W];
  wire [1:0] desc_verdict = head_desc[MFB_DESC_VERDICT_LSB+:2];
  wire desc_cbank = head_desc[MFB_DESC_CBANK_BIT];
  wire desc_bset_start = head_desc[MFB_DESC_BSET_START_BIT];
  wire desc_bset_end = head_desc[MFB_DESC_BSET_END_BIT];
  wire desc_break = head_desc[MFB_DESC_BREAK_BIT];

  // sequencer state
  reg [2:0] state;
  reg [2:0] state_next;
  reg start_done;
  reg cand_done;
  reg [MFB_TRIAL_W-1:0] series_trial;
  reg series_bset_end;
  reg flush_req;
  reg flush_seen;
  reg flush_active;
  reg no_carry;
  reg [MFB_BEAM_W:0] flush_beam;

  // open block set
  reg set_open;
  reg [MFB_BEAM_W-1:0] set_beam;
  reg [MFB_INDEX_W-1:0] set_index;
  reg set_bank;
  reg set_break;
  reg set_gap;
  reg set_flush;
  reg [MFB_LINK_W-1:0] set_link;
  reg [TW-1:0] set_block_end;
  reg [15:0] set_closed;
  reg [15:0] set_forced;

  // carry store bookkeeping per beam
  reg [CW-1:0] carry_count[0:MFB_BEAMS-1];
  reg [MFB_INDEX_W-1:0] carry_index[0:MFB_BEAMS-1];
  reg carry_bank[0:MFB_BEAMS-1];
  wire [BEAM_ADDR_W-1:0] set_slot = set_beam[BEAM_ADDR_W-1:0];

  // The open set's count is mirrored in a register of its own, because the beam select in front of
  // the drain's decision and the carry store's address made the longest path of the unit
  reg [CW-1:0] set_carry_count;
  wire [CW-1:0] beam_carry_count = set_carry_count;

  // reload
  reg [CW-1:0] open_issued;
  reg open_pending;
  reg [MFB_OPEN_W-1:0] open_slot;

  // Cluster table
  wire table_cand_valid;
  wire table_cand_ready;
  reg [MFB_BEST_W-1:0] table_cand_best;
  wire table_sweep_valid;
  wire table_sweep_all;
  wire table_drain_valid;
  wire table_drain_ready;
  wire [DW-1:0] table_drain_entry;
  wire [MFB_OPEN_W-1:0] table_drain_index;
  wire table_drain_early;
  wire table_pipe_empty;
  wire table_quiet_next;
  wire [MFB_CARRY_W-1:0] carry_rdata;
  wire record_clear;
  wire record_valid;
  wire [MFB_RECORD_W-1:0] record_addr;
  wire [MFB_OPEN_W-1:0] record_index;
  wire [MFB_TRIAL_W-1:0] record_trial;
  wire [MFB_REL_W-1:0] record_lo;
  wire [MFB_REL_W-1:0] record_hi;
  wire [MFB_RECORD_COUNT_W-1:0] record_count;
  wire drop_valid;
  wire [MFB_RECORD_W-1:0] drop_addr;
  wire fold_valid;
  wire [MFB_OPEN_W-1:0] fold_from;
  wire [MFB_OPEN_W-1:0] fold_to;
  wire shift_valid;
  reg [1:0] shift_step;
  wire word_valid;
  wire [MFB_OPEN_W-1:0] word_index;
  wire [1:0] word_slot;
  wire [MFB_REL_W-1:0] word_lo;
  wire [MFB_REL_W-1:0] word_hi;
  wire retire_valid;
  wire [MFB_OPEN_W-1:0] retire_index;

  mfb_clus_table u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_link        (set_link),
      .table_base        (set_index[MFB_REL_W-1:0]),
      .table_cand_valid  (table_cand_valid),
      .table_cand_ready  (table_cand_ready),
      .table_cand_best   (table_cand_best),
      .table_record_clear(record_clear),
      .table_record_valid(record_valid),
      .table_record_addr (record_addr),
      .table_record_index(record_index),
      .table_record_trial(record_trial),
      .table_record_lo   (record_lo),
      .table_record_hi   (record_hi),
      .table_record_count(record_count),
      .table_drop_valid  (drop_valid),
      .table_drop_addr   (drop_addr),
      .table_fold_valid  (fold_valid),
      .table_fold_from   (fold_from),
      .table_fold_to     (fold_to),
      .table_shift_valid (shift_valid),
      .table_shift_step  (shift_step),
      .table_trace_valid (word_valid),
      .table_trace_index (word_index),
      .table_trace_slot  (word_slot),
      .table_trace_lo    (word_lo),
      .table_trace_hi    (word_hi),
      .table_sweep_valid (table_sweep_valid),
      .table_sweep_all   (table_sweep_all),
      .table_sweep_trial (series_trial),
      .table_load_valid  (open_pending),
      .table_load_index  (open_slot),
      .table_load_word   (carry_rdata),
      .table_drain_valid (table_drain_valid),
      .table_drain_ready (table_drain_ready),
      .table_drain_entry (table_drain_entry),
      .table_drain_index (table_drain_index),
      .table_drain_early (table_drain_early),
      .table_retire_valid(retire_valid),
      .table_retire_index(retire_index),
      .table_pipe_empty  (table_pipe_empty),
      .table_quiet_next  (table_quiet_next)
  );

  always @(*) begin
    table_cand_best = {MFB_BEST_W{1'b0}};
    table_cand_best[MFB_BEST_SNR_LSB+:MFB_SNR_W] = head[MFB_EV_SNR_LSB+:MFB_SNR_W];
    table_cand_best[MFB_BEST_TOA_LSB+:MFB_TOA_W] = head[MFB_EV_TOA_LSB+:MFB_TOA_W];
    table_cand_best[MFB_BEST_TRIAL_LSB+:MFB_TRIAL_W] = series_trial;
    table_cand_best[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W] = head[MFB_EV_LEVEL_LSB+:MFB_LEVEL_W];
    table_cand_best[MFB_BEST_TMPL_LSB+:MFB_TMPL_W] = head[MFB_EV_TMPL_LSB+:MFB_TMPL_W];
    table_cand_best[MFB_BEST_TAUS_LSB+:MFB_TAUS_W] = head[MFB_EV_TAUS_LSB+:MFB_TAUS_W];
    table_cand_best[MFB_BEST_TAU8_LSB+:MFB_TAU8_W] = head[MFB_EV_TAU8_LSB+:MFB_TAU8_W];
    table_cand_best[MFB_BEST_GAP_BIT] = head[MFB_EV_GAP_BIT];
    table_cand_best[MFB_BEST_SAT_BIT] = head[MFB_EV_SAT_BIT];
  end

  // Drain pipeline
  reg d1_valid;
  reg [DW-1:0] d1_entry;
  reg [MFB_OPEN_W-1:0] d1_index;
  reg d1_early;
  reg d2_valid;
  reg [DW-1:0] d2_entry;
  reg [MFB_OPEN_W-1:0] d2_index;
  reg d2_early;
  reg [TW-1:0] d2_distance;
  reg [HORIZON_W-1:0] d2_horizon;
  reg [1:0] d2_action;
  reg d2_count_full;
  reg d2_count_forced;

  wire out_free = !clus_out_valid || clus_out_ready;
  wire d2_advance = d2_valid && ((d2_action == ACT_CARRY) || out_free);
  wire d1_advance = d1_valid && (!d2_valid || d2_advance);
  wire drain_idle = !table_drain_valid && !d1_valid && !d2_valid;
  assign table_drain_ready = !d1_valid || d1_advance;

  // carry horizon test
  wire [MFB_LEVEL_W-1:0] d1_level_hi = d1_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W];
  wire [MFB_LEVEL_W:0] d1_shift = ({1'b0, d1_level_hi} + 1'b1 > MFB_LEVELS - 1) ?
      MFB_LEVELS - 1 : {1'b0, d1_level_hi} + 1'b1;
  wire [HORIZON_W-1:0] d1_lookback = MFB_HIST[HORIZON_W-1:0] << d1_shift;
  wire [HORIZON_W-1:0] d1_horizon = {2'b00, set_link} + d1_lookback;
  wire [TW-1:0] d1_distance = set_block_end - d1_entry[MFB_ENTRY_TIME_HI_LSB+:TW];
  wire d2_near = $signed(
      {d2_distance[TW-1], d2_distance}
  ) <= $signed(
      {{(TW + 1 - HORIZON_W) {1'b0}}, d2_horizon}
  );
  wire d2_carried = d2_entry[MFB_ENTRY_CARRIED_BIT];
  wire d2_incomplete = d2_entry[MFB_ENTRY_INCOMPLETE_BIT];

  // An entry near the block end is carried once. An entry that would be carried again, or whose
  // log or carry store ran out of room, closes forced instead.
  always @(*) begin
    d2_action = ACT_CLOSE;
    d2_count_full = 1'b0;
    d2_count_forced = 1'b0;
    if (d2_early) begin
      d2_action = ACT_FORCED;
    end else if (no_carry || !d2_near) begin
      d2_action = ACT_CLOSE;
    end else if (d2_carried) begin
      d2_action = ACT_FORCED;
      d2_count_forced = 1'b1;
    end else if (d2_incomplete || beam_carry_count[CW-1]) begin
      d2_action = ACT_FORCED;
      d2_count_full = 1'b1;
    end else begin
      d2_action = ACT_CARRY;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
    end else begin
      if (table_drain_valid && table_drain_ready) begin
        d1_valid <= 1'b1;
      end else if (d1_advance) begin
        d1_valid <= 1'b0;
      end
      if (d1_advance) begin
        d2_valid <= 1'b1;
      end else if (d2_advance) begin
        d2_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (table_drain_valid && table_drain_ready) begin
      d1_entry <= table_drain_entry;
      d1_index <= table_drain_index;
      d1_early <= table_drain_early;
    end
    if (d1_advance) begin
      d2_entry <= d1_entry;
      d2_index <= d1_index;
      d2_early <= d1_early;
      d2_distance <= d1_distance;
      d2_horizon <= d1_horizon;
    end
  end

  // Candidate record
  reg [MFB_REC_W-1:0] d2_record;
  wire [MFB_BEST_W-1:0] d2_best = d2_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W];
  wire [MFB_TOA_W-1:0] d2_toa = d2_best[MFB_BEST_TOA_LSB+:MFB_TOA_W];
  wire [MFB_LEVEL_W-1:0] d2_hold_level = d2_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_LEVEL_LSB+:MFB_LEVEL_W];
  wire [MFB_TAUS_W-1:0] d2_hold_taus = d2_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_TAUS_LSB+:MFB_TAUS_W];
  wire [MFB_TAU8_W-1:0] d2_hold_tau8 = d2_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_TAU8_LSB+:MFB_TAU8_W];

  always @(*) begin
    d2_record = {MFB_REC_W{1'b0}};
    d2_record[MFB_CR_TOA_INT_LSB+:64] = d2_toa[MFB_TOA_W-1:MFB_TOA_FRAC];
    d2_record[MFB_CR_TOA_FRAC_LSB+:MFB_TOA_FRAC] = d2_toa[MFB_TOA_FRAC-1:0];
    d2_record[MFB_CR_SNR_LSB+:MFB_SNR_W] = d2_best[MFB_BEST_SNR_LSB+:MFB_SNR_W];
    d2_record[MFB_CR_LEVEL_LSB+:MFB_LEVEL_W] = d2_best[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W];
    d2_record[MFB_CR_TMPL_LSB+:MFB_TMPL_W] = d2_best[MFB_BEST_TMPL_LSB+:MFB_TMPL_W];
    d2_record[MFB_CR_TAUS_LSB+:MFB_TAUS_W] = d2_hold_taus;
    d2_record[MFB_CR_TAU8_LSB+:MFB_TAU8_W] = d2_hold_tau8;
    d2_record[MFB_CR_TAU_LEVEL_LSB+:MFB_LEVEL_W] = d2_hold_level;
    d2_record[MFB_CR_SAT_BIT] = d2_entry[MFB_ENTRY_SAT_BIT];
    d2_record[MFB_CR_TRIAL_LSB+:MFB_TRIAL_W] = d2_best[MFB_BEST_TRIAL_LSB+:MFB_TRIAL_W];
    d2_record[MFB_CR_BEAM_LSB+:MFB_BEAM_W] = set_beam;
    d2_record[MFB_CR_GAP_BIT] = d2_best[MFB_BEST_GAP_BIT];
    d2_record[MFB_CR_CARRIED_BIT] = d2_carried;
    d2_record[MFB_CR_FORCED_BIT] = (d2_action == ACT_FORCED);
    d2_record[MFB_CR_MEMBERS_LSB+:MFB_CLUS_COUNT_W] =
        d2_entry[MFB_ENTRY_COUNT_LSB+:MFB_CLUS_COUNT_W];
    d2_record[MFB_CR_TRIAL_LO_LSB+:MFB_TRIAL_W] = d2_entry[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W];
    d2_record[MFB_CR_TRIAL_HI_LSB+:MFB_TRIAL_W] = d2_entry[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W];
    d2_record[MFB_CR_LEVEL_LO_LSB+:MFB_LEVEL_W] = d2_entry[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W];
    d2_record[MFB_CR_LEVEL_HI_LSB+:MFB_LEVEL_W] = d2_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W];
    d2_record[MFB_CR_SPAN_LSB+:TW] =
        d2_entry[MFB_ENTRY_TIME_HI_LSB+:TW] - d2_entry[MFB_ENTRY_TIME_LO_LSB+:TW];
    d2_record[MFB_REC_TYPE_LSB+:8] = MFB_REC_TYPE_CAND;
  end

  // List header template
  reg [MFB_REC_W-1:0] header_record;

  always @(*) begin
    header_record = {MFB_REC_W{1'b0}};
    header_record[MFB_LH_INDEX_LSB+:MFB_INDEX_W] = set_index;
    header_record[MFB_LH_BEAM_LSB+:MFB_BEAM_W] = set_beam;
    header_record[MFB_LH_CLOSED_LSB+:16] = set_closed;
    header_record[MFB_LH_EARLY_LSB+:16] = set_forced;
    header_record[MFB_LH_GAP_BIT] = set_gap;
    header_record[MFB_LH_BREAK_BIT] = set_break;
    header_record[MFB_LH_FLUSH_BIT] = set_flush;
    header_record[MFB_LH_CBANK_BIT] = set_bank;
    header_record[MFB_REC_TYPE_LSB+:8] = MFB_REC_TYPE_HEADER;
  end

  // Carry store
  wire carry_write = d2_advance && (d2_action == ACT_CARRY);
  wire open_read = (state == ST_OPEN) && (open_issued != beam_carry_count);
  // Reloads happen only in ST_OPEN and carries never do, so the state picks the address
  wire [CARRY_ADDR_W-1:0] carry_addr = (state == ST_OPEN) ?
      {set_slot, open_issued[MFB_OPEN_W-1:0]} : {set_slot, beam_carry_count[MFB_OPEN_W-1:0]};

  mfb_ram_sp #(
      .WIDTH (MFB_CARRY_W),
      .DEPTH (CARRY_DEPTH),
      .ADDR_W(CARRY_ADDR_W)
  ) u_carry (
      .clk      (clk),
      .ram_en   (carry_write || open_read),
      .ram_we   (carry_write),
      .ram_addr (carry_addr),
      .ram_wdata(d2_entry[0+:MFB_CARRY_W]),
      .ram_rdata(carry_rdata)
  );

  // Sequencer steps for the bundle at the FIFO head
  wire run = (state == ST_RUN);
  wire quiet = table_pipe_empty && drain_idle;
  wire step_start = run && head_valid && head[MFB_EV_START_BIT] && !start_done;
  wire step_cand = run && head_valid && head[MFB_EV_CAND_BIT] && !cand_done && !step_start;
  wire step_end = run && head_valid && head[MFB_EV_END_BIT] && !step_start && !step_cand;
  wire new_set = desc_bset_start || !set_open;
  wire start_close = step_start && new_set && set_open && quiet;
  wire start_open = step_start && new_set && !set_open && quiet;
  wire start_join = step_start && !new_set && table_pipe_empty;
  wire start_exec = start_open || start_join;
  wire cand_exec = step_cand && table_cand_ready;
  wire end_exec = step_end && quiet;
  wire last_start = !head[MFB_EV_CAND_BIT] && !head[MFB_EV_END_BIT];
  wire last_cand = !head[MFB_EV_END_BIT];
  wire flush_begin = run && flush_req && fifo_empty && quiet;

  assign head_pop = end_exec || (cand_exec && last_cand) || (start_exec && last_start) ||
      (run && head_valid && !head[MFB_EV_START_BIT] && !head[MFB_EV_CAND_BIT] &&
      !head[MFB_EV_END_BIT]);
  assign table_cand_valid = step_cand;
  assign table_sweep_valid = end_exec || start_close || (flush_begin && set_open) ||
      ((state == ST_CLOSE_SWEEP) && quiet);
  assign table_sweep_all = !end_exec;

  wire open_done = (state == ST_OPEN) && !open_read && !open_pending;
  wire flush_scan_end = (state == ST_FLUSH_SCAN) && (flush_beam == MFB_BEAMS);
  wire [MFB_BEAM_W-1:0] scan_beam = flush_beam[MFB_BEAM_W-1:0];
  wire [BEAM_ADDR_W-1:0] scan_slot = flush_beam[BEAM_ADDR_W-1:0];
  wire scan_open = !flush_scan_end && (state == ST_FLUSH_SCAN) &&
      (carry_count[scan_slot] != {CW{1'b0}});
  wire trace_pending;
  wire deliver_done;
  wire copy_done;
  wire [MFB_TRIAL_W:0] trial_step = {1'b0, desc_trial} - {1'b0, series_trial};

  // The extent window moves with the trial, and a new set starts it empty
  assign shift_valid = start_exec;
  always @(*) begin
    shift_step = 2'd0;
    if (start_join && (trial_step == 1)) begin
      shift_step = 2'd1;
    end else if (start_join && (trial_step == 2)) begin
      shift_step = 2'd2;
    end
  end

  assign record_clear = start_open || scan_open;

  // Only an opening set takes up the carried words, so a flush's open needs no time base
  wire [MFB_LINK_W-1:0] desc_link = desc_cbank ? regs_thr_bank1[MFB_THR_LINK_LSB+:MFB_LINK_W] :
      regs_thr_bank0[MFB_THR_LINK_LSB+:MFB_LINK_W];
  wire [TW-1:0] open_origin = carry_index[desc_beam[BEAM_ADDR_W-1:0]][TW-1:0];
  assign retire_valid = d2_advance;
  assign retire_index = d2_index;

  mfb_clus_trace u_trace (
      .clk               (clk),
      .rst_n             (rst_n),
      .trace_open_valid  (record_clear),
      .trace_open_beam   (start_open ? desc_beam[BEAM_ADDR_W-1:0] : scan_slot),
      .trace_open_index  (desc_index[TW-1:0]),
      .trace_open_origin (open_origin),
      .trace_open_link   (desc_link),
      .trace_record_valid(record_valid),
      .trace_record_addr (record_addr),
      .trace_record_index(record_index),
      .trace_record_trial(record_trial),
      .trace_record_lo   (record_lo),
      .trace_record_hi   (record_hi),
      .trace_record_count(record_count),
      .trace_drop_valid  (drop_valid),
      .trace_drop_addr   (drop_addr),
      .trace_fold_valid  (fold_valid),
      .trace_fold_from   (fold_from),
      .trace_fold_to     (fold_to),
      .trace_fate_valid  (d2_advance),
      .trace_fate_index  (d2_index),
      .trace_fate_carry  (carry_write),
      .trace_fate_slot   (beam_carry_count[MFB_OPEN_W-1:0]),
      .trace_load_valid  (open_pending),
      .trace_load_index  (open_slot),
      .trace_copy        (state == ST_COPY),
      .trace_copy_done   (copy_done),
      .trace_deliver     (state == ST_TRACE),
      .trace_trial       (series_trial),
      .trace_deliver_done(deliver_done),
      .trace_pending     (trace_pending),
      .trace_word_valid  (word_valid),
      .trace_word_index  (word_index),
      .trace_word_slot   (word_slot),
      .trace_word_lo     (word_lo),
      .trace_word_hi     (word_hi)
  );


  integer beam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_RUN;
      start_done <= 1'b0;
      cand_done <= 1'b0;
      series_trial <= {MFB_TRIAL_W{1'b0}};
      series_bset_end <= 1'b0;
      flush_req <= 1'b0;
      flush_seen <= 1'b0;
      flush_active <= 1'b0;
      no_carry <= 1'b0;
      flush_beam <= {(MFB_BEAM_W + 1) {1'b0}};
      set_open <= 1'b0;
      set_beam <= {MFB_BEAM_W{1'b0}};
      set_index <= {MFB_INDEX_W{1'b0}};
      set_bank <= 1'b0;
      set_break <= 1'b0;
      set_gap <= 1'b0;
      set_flush <= 1'b0;
      set_link <= {MFB_LINK_W{1'b0}};
      set_block_end <= {TW{1'b0}};
      set_closed <= 16'd0;
      set_forced <= 16'd0;
      open_issued <= {CW{1'b0}};
      open_pending <= 1'b0;
      open_slot <= {MFB_OPEN_W{1'b0}};
      clus_out_valid <= 1'b0;
      clus_out_rec <= {MFB_REC_W{1'b0}};
      clus_out_end <= 1'b0;
      clus_flush_done <= 1'b0;
      clus_cnt_early <= 1'b0;
      clus_cnt_carry_full <= 1'b0;
      clus_cnt_forced <= 1'b0;
      set_carry_count <= {CW{1'b0}};
      for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
        carry_count[beam] <= {CW{1'b0}};
        carry_index[beam] <= {MFB_INDEX_W{1'b0}};
        carry_bank[beam]  <= 1'b0;
      end
    end else begin
      clus_flush_done <= 1'b0;
      clus_cnt_early <= 1'b0;
      clus_cnt_carry_full <= 1'b0;
      clus_cnt_forced <= 1'b0;

      // flush request edge
      flush_seen <= regs_flush;
      if (regs_flush && !flush_seen) begin
        flush_req <= 1'b1;
      end

      // bundle steps
      if (head_pop) begin
        start_done <= 1'b0;
        cand_done  <= 1'b0;
      end else begin
        if (start_exec) begin
          start_done <= 1'b1;
        end
        if (cand_exec) begin
          cand_done <= 1'b1;
        end
      end

      state <= state_next;

      if (start_exec) begin
        series_trial <= desc_trial;
        series_bset_end <= desc_bset_end;
        if (desc_verdict == MFB_VERDICT_GAP) begin
          set_gap <= 1'b1;
        end
      end

      if (start_open) begin
        set_open <= 1'b1;
        set_beam <= desc_beam;
        set_index <= desc_index;
        set_bank <= desc_cbank;
        set_break <= desc_break;
        set_gap <= (desc_verdict == MFB_VERDICT_GAP);
        set_flush <= 1'b0;
        set_link <= desc_link;
        set_block_end <= desc_index[TW-1:0] + MFB_BLOCK;
        set_closed <= 16'd0;
        set_forced <= 16'd0;
        set_carry_count <= carry_count[desc_beam[BEAM_ADDR_W-1:0]];
        open_issued <= {CW{1'b0}};
      end

      if (flush_begin) begin
        flush_active <= 1'b1;
        no_carry <= 1'b1;
        flush_beam <= {(MFB_BEAM_W + 1) {1'b0}};
      end

      // closing a set
      if ((state == ST_HEADER) && out_free) begin
        set_open <= 1'b0;
        carry_index[set_slot] <= set_index;
        carry_bank[set_slot] <= set_bank;
      end

      // reload of the beam's carried entries
      open_pending <= open_read;
      if (open_read) begin
        open_issued <= open_issued + 1'b1;
        open_slot   <= open_issued[MFB_OPEN_W-1:0];
      end
      if (open_done) begin
        carry_count[set_slot] <= {CW{1'b0}};
        set_carry_count <= {CW{1'b0}};
      end

      // flush lists, one per beam with carried entries
      if ((state == ST_FLUSH_SCAN) && !flush_scan_end) begin
        flush_beam <= flush_beam + 1'b1;
        if (scan_open) begin
          set_open <= 1'b1;
          set_beam <= scan_beam;
          set_index <= carry_index[scan_slot];
          set_bank <= carry_bank[scan_slot];
          set_break <= 1'b0;
          set_gap <= 1'b0;
          set_flush <= 1'b1;
          set_closed <= 16'd0;
          set_forced <= 16'd0;
          set_carry_count <= carry_count[scan_slot];
          open_issued <= {CW{1'b0}};
        end
      end
      if (flush_scan_end) begin
        flush_req <= 1'b0;
        flush_active <= 1'b0;
        no_carry <= 1'b0;
        clus_flush_done <= 1'b1;
      end

      // drained entries
      if (carry_write) begin
        carry_count[set_slot] <= beam_carry_count + 1'b1;
        set_carry_count <= beam_carry_count + 1'b1;
      end
      if (d2_advance && (d2_action != ACT_CARRY)) begin
        if (set_closed != 16'hFFFF) begin
          set_closed <= set_closed + 1'b1;
        end
        if ((d2_action == ACT_FORCED) && (set_forced != 16'hFFFF)) begin
          set_forced <= set_forced + 1'b1;
        end
        clus_cnt_early <= d2_early;
        clus_cnt_carry_full <= d2_count_full;
        clus_cnt_forced <= d2_count_forced;
      end

      // output register
      if (clus_out_valid && clus_out_ready) begin
        clus_out_valid <= 1'b0;
      end
      if (d2_advance && (d2_action != ACT_CARRY)) begin
        clus_out_valid <= 1'b1;
        clus_out_rec   <= d2_record;
        clus_out_end   <= 1'b0;
      end else if ((state == ST_HEADER) && out_free) begin
        clus_out_valid <= 1'b1;
        clus_out_rec   <= header_record;
        clus_out_end   <= 1'b1;
      end
    end
  end

  // Sequencer state, where a later step of the list overrides an earlier one
  always @(*) begin
    state_next = state;
    if (start_join && trace_pending) begin
      state_next = ST_TRACE;
    end
    if ((state == ST_TRACE) && deliver_done) begin
      state_next = ST_RUN;
    end
    if (start_open) begin
      state_next = ST_OPEN;
    end
    if (start_close) begin
      state_next = ST_CLOSE_WAIT;
    end
    if (end_exec && series_bset_end) begin
      state_next = ST_CLOSE_SWEEP;
    end
    if (flush_begin) begin
      state_next = set_open ? ST_CLOSE_WAIT : ST_FLUSH_SCAN;
    end
    if ((state == ST_CLOSE_SWEEP) && quiet) begin
      state_next = ST_CLOSE_WAIT;
    end
    if ((state == ST_CLOSE_WAIT) && drain_idle) begin
      state_next = ST_COPY;
    end
    if ((state == ST_COPY) && copy_done) begin
      state_next = ST_HEADER;
    end
    if ((state == ST_HEADER) && out_free) begin
      state_next = flush_active ? ST_FLUSH_SCAN : ST_RUN;
    end
    if (open_done) begin
      state_next = flush_active ? ST_CLOSE_SWEEP : (trace_pending ? ST_TRACE : ST_RUN);
    end
    if (scan_open) begin
      state_next = ST_OPEN;
    end
    if (flush_scan_end) begin
      state_next = ST_RUN;
    end
  end

  // The idle port is a register loaded from the next value of each of its terms, because the
  // closing flags and the FIFO state behind it left too little of the period at the port.
  wire d1_valid_next = (table_drain_valid && table_drain_ready) || (d1_valid && !d1_advance);
  wire d2_valid_next = d1_advance || (d2_valid && !d2_advance);
  wire out_valid_next = (d2_advance && (d2_action != ACT_CARRY)) ||
      ((state == ST_HEADER) && out_free) || (clus_out_valid && !clus_out_ready);
  wire flush_req_next = !flush_scan_end && (flush_req || (regs_flush && !flush_seen));
  wire idle_next = (state_next == ST_RUN) && fifo_empty_next && table_quiet_next &&
      !d1_valid_next && !d2_valid_next && !out_valid_next && !flush_req_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clus_idle <= 1'b1;
    end else begin
      clus_idle <= idle_next;
    end
  end

endmodule
