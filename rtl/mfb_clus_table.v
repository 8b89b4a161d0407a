// Friends-of-friends cluster table
//
// Holds 64 open clusters in flops and takes one candidate per clock, matching it against every
// entry in one stage and updating the table in the next, with the pending update forwarded into
// the following match. Every entry keeps its time extents for the trials around the current one
// in a window that all entries share. A candidate that links several entries folds them into the
// lowest index one a clock, near candidates of entries that are not carried are sent to the member
// log, and swept entries stay in place, marked closing, until the drain takes them out.
module mfb_clus_table (
    clk,
    rst_n,
    table_link,
    table_base,
    table_cand_valid,
    table_cand_ready,
    table_cand_best,
    table_record_clear,
    table_record_valid,
    table_record_addr,
    table_record_index,
    table_record_trial,
    table_record_lo,
    table_record_hi,
    table_record_count,
    table_drop_valid,
    table_drop_addr,
    table_fold_valid,
    table_fold_from,
    table_fold_to,
    table_shift_valid,
    table_shift_step,
    table_trace_valid,
    table_trace_index,
    table_trace_slot,
    table_trace_lo,
    table_trace_hi,
    table_sweep_valid,
    table_sweep_all,
    table_sweep_trial,
    table_load_valid,
    table_load_index,
    table_load_word,
    table_drain_valid,
    table_drain_ready,
    table_drain_entry,
    table_drain_index,
    table_drain_early,
    table_retire_valid,
    table_retire_index,
    table_pipe_empty,
    table_quiet_next
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  localparam TW = MFB_CLUS_TIME_W;
  localparam RW = MFB_REL_W;
  localparam DW = MFB_ENTRY_WINDOW_LSB;

  input wire clk;
  input wire rst_n;
  input wire [MFB_LINK_W-1:0] table_link;
  input wire [RW-1:0] table_base;
  input wire table_cand_valid;
  output wire table_cand_ready;
  input wire [MFB_BEST_W-1:0] table_cand_best;
  input wire table_record_clear;
  output reg table_record_valid;
  output reg [MFB_RECORD_W-1:0] table_record_addr;
  output reg [MFB_OPEN_W-1:0] table_record_index;
  output reg [MFB_TRIAL_W-1:0] table_record_trial;
  output reg [RW-1:0] table_record_lo;
  output reg [RW-1:0] table_record_hi;
  output wire [MFB_RECORD_COUNT_W-1:0] table_record_count;
  output reg table_drop_valid;
  output reg [MFB_RECORD_W-1:0] table_drop_addr;
  output reg table_fold_valid;
  output reg [MFB_OPEN_W-1:0] table_fold_from;
  output reg [MFB_OPEN_W-1:0] table_fold_to;
  input wire table_shift_valid;
  input wire [1:0] table_shift_step;
  input wire table_trace_valid;
  input wire [MFB_OPEN_W-1:0] table_trace_index;
  input wire [1:0] table_trace_slot;
  input wire [RW-1:0] table_trace_lo;
  input wire [RW-1:0] table_trace_hi;
  input wire table_sweep_valid;
  input wire table_sweep_all;
  input wire [MFB_TRIAL_W-1:0] table_sweep_trial;
  input wire table_load_valid;
  input wire [MFB_OPEN_W-1:0] table_load_index;
  input wire [MFB_CARRY_W-1:0] table_load_word;
  output wire table_drain_valid;
  input wire table_drain_ready;
  output reg [DW-1:0] table_drain_entry;
  output wire [MFB_OPEN_W-1:0] table_drain_index;
  output wire table_drain_early;
  input wire table_retire_valid;
  input wire [MFB_OPEN_W-1:0] table_retire_index;
  output wire table_pipe_empty;
  output wire table_quiet_next;

  localparam W = MFB_ENTRY_W;
  localparam EW = MFB_EXTENT_W;
  localparam N = MFB_OPEN;
  localparam ARGMIN_LAT = 3;
  localparam HOLD_W = 3;
  localparam ARG_W = MFB_TRIAL_W + MFB_OPEN_W;
  localparam MATCH_GROUPS = 8;
  localparam PICK_COPIES = 4;

  // at least two bits set, as a tree so that it stays shallow
  function at_least_two;
    input [N-1:0] bits;
    reg [N-1:0] any;
    reg [N-1:0] many;
    integer step;
    integer node;
    begin
      any  = bits;
      many = {N{1'b0}};
      for (step = 1; step < N; step = step * 2) begin
        for (node = 0; node + step < N; node = node + 2 * step) begin
          many[node] = many[node] | many[node+step] | (any[node] & any[node+step]);
          any[node]  = any[node] | any[node+step];
        end
      end
      at_least_two = many[0];
    end
  endfunction

  function [N-1:0] lowest_bit;
    input [N-1:0] bits;
    begin
      lowest_bit = bits & (~bits + 1'b1);
    end
  endfunction

  // Each half is picked on its own and the upper half wins when it holds a bit, so that the
  // fold's next pick has no carry through all N bits
  function [N-1:0] highest_bit;
    input [N-1:0] bits;
    reg [N-1:0] reversed;
    reg [N/2-1:0] upper;
    reg [N/2-1:0] lower;
    reg [N-1:0] picked;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        reversed[bit_index] = bits[N-1-bit_index];
      end
      upper  = reversed[N/2-1:0] & (~reversed[N/2-1:0] + 1'b1);
      lower  = reversed[N-1:N/2] & (~reversed[N-1:N/2] + 1'b1);
      picked = (|bits[N-1:N/2]) ? {{(N / 2) {1'b0}}, upper} : {lower, {(N / 2) {1'b0}}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        highest_bit[bit_index] = picked[N-1-bit_index];
      end
    end
  endfunction

  function [MFB_OPEN_W-1:0] encode;
    input [N-1:0] onehot;
    integer bit_index;
    begin
      encode = {MFB_OPEN_W{1'b0}};
      for (bit_index = 0; bit_index < N; bit_index = bit_index + 1) begin
        encode = encode | ({MFB_OPEN_W{onehot[bit_index]}} & bit_index[MFB_OPEN_W-1:0]);
      end
    end
  endfunction

  // table state
  reg [N-1:0] valid_q;
  reg [N-1:0] closing_q;
  reg [N-1:0] parked_q;
  reg [N-1:0] early_q;
  wire [N*W-1:0] table_flat;

  // pipeline registers
  reg skid_valid;
  reg [MFB_BEST_W-1:0] skid_best;
  reg cand_valid_s1;
  reg [MFB_BEST_W-1:0] cand_best_s1;
  reg [RW-1:0] rel_s1;
  reg cand_valid_s2;
  reg [MFB_BEST_W-1:0] cand_best_s2;
  reg [RW-1:0] rel_s2;
  reg [RW-1:0] reach_lo_s2;
  reg [RW-1:0] reach_hi_s2;
  reg near_s2;
  reg [N-1:0] link_s2;
  reg link_any_s2;
  reg [N-1:0] fold_left_s2;
  reg [N-1:0] fold_pick_s2;
  reg [MATCH_GROUPS*MFB_LEVEL_W-1:0] level_copies_s1;
  reg [MATCH_GROUPS*RW-1:0] rel_copies_s1;
  reg [PICK_COPIES*N-1:0] pick_copies_s2;
  reg [HOLD_W-1:0] hold_s2;
  reg acc_valid_s2;
  reg [W-1:0] acc_s2;
  reg [MFB_RECORD_COUNT_W-1:0] record_count;
  reg trace_valid_q;

  wire [MFB_LEVEL_W-1:0] level_s2 = cand_best_s2[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W];
  wire [MFB_TRIAL_W-1:0] trial_s2 = cand_best_s2[MFB_BEST_TRIAL_LSB+:MFB_TRIAL_W];
  wire [TW-1:0] time_s2 = cand_best_s2[MFB_BEST_TOA_LSB+MFB_TOA_FRAC+:TW];

  // Link bounds, and the reach of the next block's deepest level, which is the same for every
  // candidate. The distance to the block end is the block length less the offset, exactly.
  localparam signed [MFB_REACH_WIDE_W-1:0] LOOKBACK = MFB_HIST << (MFB_LEVELS - 1);
  localparam signed [MFB_REACH_WIDE_W-1:0] BLOCK_WIDE = MFB_BLOCK;
  wire signed [MFB_REACH_WIDE_W-1:0] rel_wide_s1 = {
    {(MFB_REACH_WIDE_W - RW) {rel_s1[RW-1]}}, rel_s1
  };
  wire signed [MFB_REACH_WIDE_W-1:0] link_wide = {
    {(MFB_REACH_WIDE_W - MFB_LINK_W) {1'b0}}, table_link
  };
  wire [RW-1:0] reach_lo_s1 = reach_clamp(rel_wide_s1 - link_wide);
  wire [RW-1:0] reach_hi_s1 = reach_clamp(rel_wide_s1 + link_wide);
  wire near_s1 = BLOCK_WIDE - rel_wide_s1 <= link_wide + LOOKBACK;

  wire [N-1:0] carried;
  wire [N-1:0] link_s1;
  wire [N-1:0] pick_s1;

  // last trial of each entry, for the sweep and the early close
  wire [N*MFB_TRIAL_W-1:0] last_trial;
  wire [N-1:0] sweep_mask;

  // update stage decisions
  wire [N-1:0] free_mask = ~valid_q;
  wire [N-1:0] alloc_onehot = lowest_bit(free_mask);
  wire alloc_any = |free_mask;
  wire alloc_waits = |(alloc_onehot & (closing_q | parked_q));
  wire fold_many = at_least_two(fold_left_s2);
  wire fold_step = cand_valid_s2 && fold_many;
  wire [N-1:0] fold_pick = fold_pick_s2;
  wire [N-1:0] next_pick = highest_bit(fold_left_s2 & ~fold_pick);
  wire [N-1:0] target_s2 = link_any_s2 ? fold_left_s2 : alloc_onehot;
  wire commit_s2 = cand_valid_s2 && !fold_many && (link_any_s2 || (alloc_any && !alloc_waits));
  wire s1_advance = cand_valid_s1 && (!cand_valid_s2 || commit_s2);

  // The input is taken while the skid register is empty, so the ready is a flop
  wire s1_free = !cand_valid_s1 || s1_advance;
  wire s1_load = s1_free && (skid_valid || table_cand_valid);
  wire [MFB_BEST_W-1:0] load_best = skid_valid ? skid_best : table_cand_best;
  wire [RW-1:0] cand_time = load_best[MFB_BEST_TOA_LSB+MFB_TOA_FRAC+:RW];

  // Time relative to the set's index, exact in RW bits by the bound on candidate stamps
  wire [RW-1:0] cand_rel = cand_time - table_base;
  wire result_carried = |(link_s2 & carried);
  wire record_room = (record_count != MFB_RECORD);

  // early close of a full table
  reg [MFB_OPEN_W-1:0] argmin_q;
  wire evict = cand_valid_s2 && !link_any_s2 && !alloc_any && (hold_s2 >= ARGMIN_LAT);
  wire [N-1:0] evict_onehot = evict ? ({{(N - 1) {1'b0}}, 1'b1} << argmin_q) : {N{1'b0}};

  // drain port
  wire [N-1:0] drain_onehot = lowest_bit(closing_q);
  wire drain_take = table_drain_valid && table_drain_ready;
  wire [N-1:0] drain_clear = drain_take ? drain_onehot : {N{1'b0}};
  wire [N-1:0] retire_clear = table_retire_valid ?
      ({{(N - 1) {1'b0}}, 1'b1} << table_retire_index) : {N{1'b0}};

  assign table_drain_valid = |closing_q;
  assign table_drain_index = encode(drain_onehot);
  assign table_drain_early = |(drain_onehot & early_q);
  assign table_cand_ready  = !skid_valid;
  assign table_pipe_empty  = !skid_valid && !cand_valid_s1 && !cand_valid_s2 && !trace_valid_q;

  // Next state of the flags above, for the unit's idle register
  wire skid_valid_next = !s1_free && (skid_valid || (table_cand_valid && table_cand_ready));
  wire cand_valid_s1_next = s1_load || (cand_valid_s1 && !s1_advance);
  wire cand_valid_s2_next = s1_advance || (cand_valid_s2 && !commit_s2);
  wire [N-1:0] closing_next = (closing_q & ~drain_clear) | sweep_mask | evict_onehot;
  assign table_quiet_next = !skid_valid_next && !cand_valid_s1_next && !cand_valid_s2_next &&
      !table_trace_valid && !(|closing_next);
  assign table_record_count = record_count;

  // Match stage
  mfb_clus_match #(
      .GROUPS(MATCH_GROUPS)
  ) u_match (
      .match_table        (table_flat),
      .match_valid        (valid_q),
      .match_level        (level_copies_s1),
      .match_time         (rel_copies_s1),
      .match_pending_valid(cand_valid_s2),
      .match_pending_set  (link_s2),
      .match_pending_level(level_s2),
      .match_pending_lo   (reach_lo_s2),
      .match_pending_hi   (reach_hi_s2),
      .match_target       (target_s2),
      .match_link         (link_s1),
      .match_pick         (pick_s1)
  );

  // Entry flags for the drain and the sweep
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_flags
      wire [W-1:0] e = table_flat[entry*W+:W];

      assign carried[entry] = e[MFB_ENTRY_CARRIED_BIT];
      assign last_trial[entry*MFB_TRIAL_W+:MFB_TRIAL_W] = e[MFB_ENTRY_LAST_LSB+:MFB_TRIAL_W];
      assign sweep_mask[entry] = table_sweep_valid && valid_q[entry] &&
          (table_sweep_all || (last_trial[entry*MFB_TRIAL_W+:MFB_TRIAL_W] < table_sweep_trial));
    end
  endgenerate

  // Fold and single-link update share one entry multiplexer and one union
  reg [W-1:0] picked_entry;
  reg [W-1:0] cand_entry;
  wire [W-1:0] new_entry;
  wire new_valid;
  integer index;

  // bits of the entry that copy number copy of the pick selects
  function [W-1:0] copy_columns;
    input integer copy;
    integer column;
    begin
      for (column = 0; column < W; column = column + 1) begin
        copy_columns[column] = (column * PICK_COPIES / W) == copy;
      end
    end
  endfunction

  integer copy;

  always @(*) begin
    picked_entry = {W{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      for (copy = 0; copy < PICK_COPIES; copy = copy + 1) begin
        picked_entry = picked_entry |
            ({W{pick_copies_s2[copy*N+index]}} & copy_columns(copy) & table_flat[index*W+:W]);
      end
    end
  end

  // Tau class: 2 when the tau state has the grid on both sides or the level range ends there
  wire [MFB_TAUS_W-1:0] taus_s2 = cand_best_s2[MFB_BEST_TAUS_LSB+:MFB_TAUS_W];
  localparam integer TAUS_LAST = MFB_TAU_STATES - 1;
  localparam integer LEVEL_LAST = MFB_LEVELS - 1;
  localparam [MFB_TAUS_W-1:0] TAUS_TOP = TAUS_LAST[MFB_TAUS_W-1:0];
  localparam [MFB_LEVEL_W-1:0] LEVEL_TOP = LEVEL_LAST[MFB_LEVEL_W-1:0];
  wire tau_below = (taus_s2 > 2'd1) || (level_s2 == {MFB_LEVEL_W{1'b0}});
  wire tau_above = (taus_s2 < TAUS_TOP) || (level_s2 == LEVEL_TOP);
  wire [1:0] tau_class = (taus_s2 == 0) ? 2'd0 : ((tau_below && tau_above) ? 2'd2 : 2'd1);

  always @(*) begin
    cand_entry = {W{1'b0}};
    cand_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_CLASS_LSB+:2] = tau_class;
    cand_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_SNR_LSB+:MFB_SNR_W] =
        cand_best_s2[MFB_BEST_SNR_LSB+:MFB_SNR_W];
    cand_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_LEVEL_LSB+:MFB_LEVEL_W] = level_s2;
    cand_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_TAUS_LSB+:MFB_TAUS_W] = taus_s2;
    cand_entry[MFB_ENTRY_HOLD_LSB+MFB_HOLD_TAU8_LSB+:MFB_TAU8_W] =
        cand_best_s2[MFB_BEST_TAU8_LSB+:MFB_TAU8_W];
    cand_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W] = cand_best_s2;
    cand_entry[MFB_ENTRY_SAT_BIT] = cand_best_s2[MFB_BEST_SAT_BIT];
    cand_entry[MFB_ENTRY_COUNT_LSB+:MFB_CLUS_COUNT_W] = 1;
    cand_entry[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W] = trial_s2;
    cand_entry[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W] = trial_s2;
    cand_entry[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W] = level_s2;
    cand_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W] = level_s2;
    cand_entry[MFB_ENTRY_TIME_LO_LSB+:TW] = time_s2;
    cand_entry[MFB_ENTRY_TIME_HI_LSB+:TW] = time_s2;
    cand_entry[MFB_ENTRY_LAST_LSB+:MFB_TRIAL_W] = trial_s2;
    cand_entry[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_VALID_BIT] = near_s2 && !result_carried;
    cand_entry[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_LO_LSB+:RW] = rel_s2;
    cand_entry[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_HI_LSB+:RW] = rel_s2;
    cand_entry[MFB_ENTRY_WINDOW_LSB+EW+MFB_EXTENT_VALID_BIT] = 1'b1;
    cand_entry[MFB_ENTRY_WINDOW_LSB+EW+MFB_EXTENT_LO_LSB+:RW] = reach_lo_s2;
    cand_entry[MFB_ENTRY_WINDOW_LSB+EW+MFB_EXTENT_HI_LSB+:RW] = reach_hi_s2;
  end

  // The linked entry goes in as the first operand, so the lower index wins a tie of best members
  wire [W-1:0] second_entry = acc_valid_s2 ? acc_s2 : cand_entry;
  wire union_drop;

  mfb_clus_union u_union (
      .union_a_valid(|fold_pick),
      .union_a_entry(picked_entry),
      .union_b_valid(1'b1),
      .union_b_entry(second_entry),
      .union_y_valid(new_valid),
      .union_y_entry(new_entry),
      .union_y_drop (union_drop)
  );

  // Log word of the current trial: rewritten while the entry has one, else taken while there is room
  wire union_near = new_entry[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_VALID_BIT];
  wire union_word = new_entry[MFB_ENTRY_WORD_VALID_BIT];
  wire word_take = commit_s2 && !result_carried && union_near && !union_word && record_room;
  wire word_write = commit_s2 && !result_carried && union_near && (union_word || record_room);
  wire word_missed = !result_carried && union_near && !union_word && !record_room;
  reg [W-1:0] final_entry;

  always @(*) begin
    final_entry = new_entry;
    if (word_take) begin
      final_entry[MFB_ENTRY_WORD_VALID_BIT] = 1'b1;
      final_entry[MFB_ENTRY_WORD_ADDR_LSB+:MFB_RECORD_W] = record_count[MFB_RECORD_W-1:0];
      final_entry[MFB_ENTRY_RECORDED_BIT] = 1'b1;
      final_entry[MFB_ENTRY_RECORD_HI_LSB+:MFB_TRIAL_W] = trial_s2;
    end
    if (word_missed) begin
      final_entry[MFB_ENTRY_INCOMPLETE_BIT] = 1'b1;
    end
  end

  // Carried entries come back with their highest recorded trial as the last trial
  reg [W-1:0] load_entry;
  always @(*) begin
    load_entry = {W{1'b0}};
    load_entry[0+:MFB_CARRY_W] = table_load_word;
    load_entry[MFB_ENTRY_LAST_LSB+:MFB_TRIAL_W] =
        table_load_word[MFB_ENTRY_RECORD_HI_LSB+:MFB_TRIAL_W];
    load_entry[MFB_ENTRY_CARRIED_BIT] = 1'b1;
  end

  // Recorded member delivered into one slot of one entry, over two clocks: the slot is read out
  // first and the union written in the next clock. Words come at most every other clock, so the
  // next word always reads the slot after the write.
  wire [N-1:0] trace_onehot = table_trace_valid ?
      ({{(N - 1) {1'b0}}, 1'b1} << table_trace_index) : {N{1'b0}};
  reg [MFB_WINDOW_SLOTS*EW-1:0] trace_window;
  reg [EW-1:0] trace_old;
  reg [N-1:0] trace_onehot_q;
  reg [1:0] trace_slot_q;
  reg [EW-1:0] trace_old_q;
  reg [RW-1:0] trace_lo_q;
  reg [RW-1:0] trace_hi_q;
  reg [EW-1:0] trace_new;

  always @(*) begin
    trace_window = {(MFB_WINDOW_SLOTS * EW) {1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      trace_window = trace_window | ({(MFB_WINDOW_SLOTS * EW) {trace_onehot[index]}} &
          table_flat[index*W+MFB_ENTRY_WINDOW_LSB+:MFB_WINDOW_SLOTS*EW]);
    end
    case (table_trace_slot)
      2'd0: trace_old = trace_window[0+:EW];
      2'd1: trace_old = trace_window[EW+:EW];
      default: trace_old = trace_window[2*EW+:EW];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_valid_q  <= 1'b0;
      trace_onehot_q <= {N{1'b0}};
    end else begin
      trace_valid_q  <= table_trace_valid;
      trace_onehot_q <= trace_onehot;
    end
  end

  always @(posedge clk) begin
    trace_slot_q <= table_trace_slot;
    trace_old_q  <= trace_old;
    trace_lo_q   <= table_trace_lo;
    trace_hi_q   <= table_trace_hi;
  end

  always @(*) begin
    trace_new = trace_old_q;
    trace_new[MFB_EXTENT_VALID_BIT] = 1'b1;
    if (!trace_old_q[MFB_EXTENT_VALID_BIT] || ($signed(
            trace_lo_q
        ) < $signed(
            trace_old_q[MFB_EXTENT_LO_LSB+:RW]
        ))) begin
      trace_new[MFB_EXTENT_LO_LSB+:RW] = trace_lo_q;
    end
    if (!trace_old_q[MFB_EXTENT_VALID_BIT] || ($signed(
            trace_hi_q
        ) > $signed(
            trace_old_q[MFB_EXTENT_HI_LSB+:RW]
        ))) begin
      trace_new[MFB_EXTENT_HI_LSB+:RW] = trace_hi_q;
    end
  end

  wire [N-1:0] load_onehot = table_load_valid ?
      ({{(N - 1) {1'b0}}, 1'b1} << table_load_index) : {N{1'b0}};
  wire [N-1:0] commit_target = (commit_s2 && new_valid) ? target_s2 : {N{1'b0}};
  wire [N-1:0] commit_free = commit_s2 ? (link_s2 & ~target_s2) : {N{1'b0}};

  // Entry storage
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      reg  [ W-1:0] entry_q;
      wire [EW-1:0] window_mid = entry_q[MFB_ENTRY_WINDOW_LSB+EW+:EW];
      wire [EW-1:0] window_high = entry_q[MFB_ENTRY_WINDOW_LSB+2*EW+:EW];

      // No reset, because valid_q says which entries hold anything
      always @(posedge clk) begin
        if (load_onehot[entry]) begin
          entry_q <= load_entry;
        end else if (commit_target[entry]) begin
          entry_q <= final_entry;
        end else if (trace_onehot_q[entry]) begin
          case (trace_slot_q)
            2'd0: entry_q[MFB_ENTRY_WINDOW_LSB+:EW] <= trace_new;
            2'd1: entry_q[MFB_ENTRY_WINDOW_LSB+EW+:EW] <= trace_new;
            default: entry_q[MFB_ENTRY_WINDOW_LSB+2*EW+:EW] <= trace_new;
          endcase
        end else if (table_shift_valid) begin
          entry_q[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_VALID_BIT] <= 1'b0;
          entry_q[MFB_ENTRY_WORD_VALID_BIT] <= 1'b0;
          case (table_shift_step)
            2'd1:
            entry_q[MFB_ENTRY_WINDOW_LSB+:MFB_WINDOW_SLOTS*EW] <= {
              {EW{1'b0}}, window_high, window_mid
            };
            2'd2:
            entry_q[MFB_ENTRY_WINDOW_LSB+:MFB_WINDOW_SLOTS*EW] <= {
              {EW{1'b0}}, {EW{1'b0}}, window_high
            };
            default:
            entry_q[MFB_ENTRY_WINDOW_LSB+:MFB_WINDOW_SLOTS*EW] <= {(MFB_WINDOW_SLOTS * EW) {1'b0}};
          endcase
        end
      end

      assign table_flat[entry*W+:W] = entry_q;
    end
  endgenerate

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= {N{1'b0}};
      closing_q <= {N{1'b0}};
      parked_q  <= {N{1'b0}};
      early_q   <= {N{1'b0}};
    end else begin
      valid_q <= (valid_q & ~commit_free & ~sweep_mask & ~evict_onehot) | commit_target | load_onehot;
      closing_q <= closing_next;
      parked_q <= (parked_q & ~retire_clear) | drain_clear;
      early_q <= (early_q & ~drain_clear) | evict_onehot;
    end
  end

  // Drain mux, without the extent window
  always @(*) begin
    table_drain_entry = {DW{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      table_drain_entry = table_drain_entry | ({DW{drain_onehot[index]}} & table_flat[index*W+:DW]);
    end
  end

  // Match, fold and update stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
      cand_valid_s1 <= 1'b0;
      cand_valid_s2 <= 1'b0;
      hold_s2 <= {HOLD_W{1'b0}};
      acc_valid_s2 <= 1'b0;
      record_count <= {MFB_RECORD_COUNT_W{1'b0}};
      table_record_valid <= 1'b0;
      table_fold_valid <= 1'b0;
      table_drop_valid <= 1'b0;
    end else begin
      skid_valid <= skid_valid_next;
      cand_valid_s1 <= cand_valid_s1_next;
      cand_valid_s2 <= cand_valid_s2_next;

      if (s1_advance) begin
        hold_s2 <= {HOLD_W{1'b0}};
      end else if (cand_valid_s2 && (hold_s2 != {HOLD_W{1'b1}})) begin
        hold_s2 <= hold_s2 + 1'b1;
      end

      if (s1_advance || commit_s2) begin
        acc_valid_s2 <= 1'b0;
      end else if (fold_step) begin
        acc_valid_s2 <= 1'b1;
      end

      if (table_record_clear) begin
        record_count <= {MFB_RECORD_COUNT_W{1'b0}};
      end else if (word_take) begin
        record_count <= record_count + 1'b1;
      end
      table_record_valid <= word_write;
      table_fold_valid   <= fold_step;
      table_drop_valid   <= (fold_step || commit_s2) && union_drop;
    end
  end

  always @(posedge clk) begin
    if (table_cand_valid && table_cand_ready) begin
      skid_best <= table_cand_best;
    end
    if (s1_load) begin
      cand_best_s1 <= load_best;
      rel_s1 <= cand_rel;
    end
    if (s1_advance) begin
      cand_best_s2 <= cand_best_s1;
      rel_s2 <= rel_s1;
      reach_lo_s2 <= reach_lo_s1;
      reach_hi_s2 <= reach_hi_s1;
      near_s2 <= near_s1;
      link_s2 <= link_s1;
      link_any_s2 <= |link_s1;
    end
    if (s1_advance) begin
      fold_left_s2 <= link_s1;
    end else if (fold_step) begin
      fold_left_s2 <= fold_left_s2 & ~fold_pick;
    end

    // The pick is registered so that the entry multiplexer does not wait for a priority encoder
    if (s1_advance) begin
      fold_pick_s2 <= pick_s1;
    end else if (fold_step) begin
      fold_pick_s2 <= next_pick;
    end

    if (fold_step) begin
      acc_s2 <= new_entry;
    end

    // member log and fold renames, one clock behind the table
    table_record_addr <= final_entry[MFB_ENTRY_WORD_ADDR_LSB+:MFB_RECORD_W];
    table_record_index <= encode(target_s2);
    table_record_trial <= trial_s2;
    table_record_lo <= final_entry[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_LO_LSB+:RW];
    table_record_hi <= final_entry[MFB_ENTRY_NEAR_LSB+MFB_EXTENT_HI_LSB+:RW];
    table_drop_addr <= second_entry[MFB_ENTRY_WORD_ADDR_LSB+:MFB_RECORD_W];
    table_fold_from <= encode(fold_pick);
    table_fold_to <= encode(lowest_bit(link_s2));
  end

  // Each bit of the candidate's level and time feeds a compare in every entry, and each pick bit
  // selects a whole entry, so every group of entries and every slice of the entry multiplexer
  // reads its own copy. Synthesis would join equal registers and give each bit all its loads
  // again, so the copies are kept by attribute.
  (* keep *)
  always @(posedge clk) begin
    if (s1_load) begin
      level_copies_s1 <= {MATCH_GROUPS{load_best[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W]}};
      rel_copies_s1   <= {MATCH_GROUPS{cand_rel}};
    end
    if (s1_advance) begin
      pick_copies_s2 <= {PICK_COPIES{pick_s1}};
    end else if (fold_step) begin
      pick_copies_s2 <= {PICK_COPIES{next_pick}};
    end
  end

  // Lowest last trial, lowest index on a tie, in three registered steps
  reg [N*ARG_W-1:0] argmin_key;
  reg [32*ARG_W-1:0] argmin_l1;
  reg [32*ARG_W-1:0] argmin_l1_q;
  reg [16*ARG_W-1:0] argmin_l2;
  reg [8*ARG_W-1:0] argmin_l3;
  reg [8*ARG_W-1:0] argmin_l3_q;
  reg [4*ARG_W-1:0] argmin_l4;
  reg [2*ARG_W-1:0] argmin_l5;
  reg [MFB_OPEN_W-1:0] argmin_l6;

  function [ARG_W-1:0] key_min;
    input [ARG_W-1:0] first;
    input [ARG_W-1:0] second;
    begin
      key_min = (second < first) ? second : first;
    end
  endfunction

  always @(*) begin
    for (index = 0; index < N; index = index + 1) begin
      argmin_key[index*ARG_W+:ARG_W] = valid_q[index] ?
          {last_trial[index*MFB_TRIAL_W+:MFB_TRIAL_W], index[MFB_OPEN_W-1:0]} : {ARG_W{1'b1}};
    end
    for (index = 0; index < 32; index = index + 1) begin
      argmin_l1[index*ARG_W+:ARG_W] =
          key_min(argmin_key[(2*index)*ARG_W+:ARG_W], argmin_key[(2*index+1)*ARG_W+:ARG_W]);
    end
    for (index = 0; index < 16; index = index + 1) begin
      argmin_l2[index*ARG_W+:ARG_W] =
          key_min(argmin_l1_q[(2*index)*ARG_W+:ARG_W], argmin_l1_q[(2*index+1)*ARG_W+:ARG_W]);
    end
    for (index = 0; index < 8; index = index + 1) begin
      argmin_l3[index*ARG_W+:ARG_W] =
          key_min(argmin_l2[(2*index)*ARG_W+:ARG_W], argmin_l2[(2*index+1)*ARG_W+:ARG_W]);
    end
    for (index = 0; index < 4; index = index + 1) begin
      argmin_l4[index*ARG_W+:ARG_W] =
          key_min(argmin_l3_q[(2*index)*ARG_W+:ARG_W], argmin_l3_q[(2*index+1)*ARG_W+:ARG_W]);
    end
    for (index = 0; index < 2; index = index + 1) begin
      argmin_l5[index*ARG_W+:ARG_W] =
          key_min(argmin_l4[(2*index)*ARG_W+:ARG_W], argmin_l4[(2*index+1)*ARG_W+:ARG_W]);
    end
    argmin_l6 = (argmin_l5[ARG_W+:ARG_W] < argmin_l5[0+:ARG_W]) ?
        argmin_l5[ARG_W+:MFB_OPEN_W] : argmin_l5[0+:MFB_OPEN_W];
  end

  always @(posedge clk) begin
    argmin_l1_q <= argmin_l1;
    argmin_l3_q <= argmin_l3;
    argmin_q <= argmin_l6;
  end

endmodule
