// Friends-of-friends cluster table
//
// Holds 64 open clusters in flops and takes one candidate per clock, matching it against every
// entry in one stage and updating the table in the next, with the pending update forwarded into
// the following match. A candidate that links several entries holds the update while the merge
// tree combines them into the lowest index, and a new entry in a full table first closes the entry
// with the lowest last trial. Swept entries stay in place, marked closing, until the drain port
// takes them out one per clock in index order.
module mfb_clus_table (
    clk,
    rst_n,
    table_link,
    table_cand_valid,
    table_cand_ready,
    table_cand_best,
    table_sweep_valid,
    table_sweep_all,
    table_sweep_trial,
    table_load_valid,
    table_load_index,
    table_load_word,
    table_drain_valid,
    table_drain_ready,
    table_drain_entry,
    table_drain_early,
    table_pipe_empty
);

  `include "mfb_defs.vh"
  `include "mfb_clus_entry.vh"

  input wire clk;
  input wire rst_n;
  input wire [MFB_LINK_W-1:0] table_link;
  input wire table_cand_valid;
  output wire table_cand_ready;
  input wire [MFB_BEST_W-1:0] table_cand_best;
  input wire table_sweep_valid;
  input wire table_sweep_all;
  input wire [MFB_TRIAL_W-1:0] table_sweep_trial;
  input wire table_load_valid;
  input wire [MFB_OPEN_W-1:0] table_load_index;
  input wire [MFB_CARRY_W-1:0] table_load_word;
  output wire table_drain_valid;
  input wire table_drain_ready;
  output reg [MFB_ENTRY_W-1:0] table_drain_entry;
  output wire table_drain_early;
  output wire table_pipe_empty;

  localparam W = MFB_ENTRY_W;
  localparam N = MFB_OPEN;
  localparam TW = MFB_CLUS_TIME_W;
  localparam MERGE_LAT = MFB_OPEN_W;
  localparam ARGMIN_LAT = 3;
  localparam HOLD_W = 3;
  localparam ARG_W = MFB_TRIAL_W + MFB_OPEN_W;

  // x - lo >= -D with the difference taken modulo 2^32 as a signed number. Comparing the
  // difference with -D would chain two carries, so we take the signs of x - lo and of
  // (x + D) - lo in parallel instead: the bound fails only when both are negative.
  function reach_low;
    input [TW-1:0] time_x;
    input [TW-1:0] time_plus;
    input [TW-1:0] time_lo;
    reg [TW-1:0] difference;
    reg [TW-1:0] widened;
    begin
      difference = time_x - time_lo;
      widened = time_plus - time_lo;
      reach_low = !(difference[TW-1] && widened[TW-1]);
    end
  endfunction

  // x - hi <= D, from the signs of x - hi and of (x - D - 1) - hi
  function reach_high;
    input [TW-1:0] time_x;
    input [TW-1:0] time_minus;
    input [TW-1:0] time_hi;
    reg [TW-1:0] difference;
    reg [TW-1:0] narrowed;
    begin
      difference = time_x - time_hi;
      narrowed   = time_minus - time_hi;
      reach_high = difference[TW-1] || narrowed[TW-1];
    end
  endfunction

  function trial_near;
    input [MFB_TRIAL_W:0] first;
    input [MFB_TRIAL_W:0] second;
    begin
      trial_near = (first == second) || (first + 1'b1 == second) || (second + 1'b1 == first);
    end
  endfunction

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

  // table state
  reg [N-1:0] valid_q;
  reg [N-1:0] closing_q;
  reg [N-1:0] early_q;
  wire [N*W-1:0] table_flat;

  // pipeline registers
  reg cand_valid_s1;
  reg [MFB_BEST_W-1:0] cand_best_s1;
  reg [TW-1:0] time_plus_s1;
  reg [TW-1:0] time_minus_s1;
  reg cand_valid_s2;
  reg [MFB_BEST_W-1:0] cand_best_s2;
  reg [N-1:0] link_s2;
  reg [HOLD_W-1:0] hold_s2;

  wire [TW-1:0] cand_time = table_cand_best[MFB_BEST_TOA_LSB+MFB_TOA_FRAC+:TW];
  wire [MFB_LEVEL_W-1:0] level_s1 = cand_best_s1[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W];
  wire [MFB_TRIAL_W-1:0] trial_s1 = cand_best_s1[MFB_BEST_TRIAL_LSB+:MFB_TRIAL_W];
  wire [TW-1:0] time_s1 = cand_best_s1[MFB_BEST_TOA_LSB+MFB_TOA_FRAC+:TW];
  wire [MFB_LEVEL_W-1:0] level_s2 = cand_best_s2[MFB_BEST_LEVEL_LSB+:MFB_LEVEL_W];
  wire [MFB_TRIAL_W-1:0] trial_s2 = cand_best_s2[MFB_BEST_TRIAL_LSB+:MFB_TRIAL_W];
  wire [TW-1:0] time_s2 = cand_best_s2[MFB_BEST_TOA_LSB+MFB_TOA_FRAC+:TW];

  // per-entry match terms for the candidate in the match stage
  wire [N-1:0] level_low_ok;
  wire [N-1:0] level_high_ok;
  wire [N-1:0] now_low_ok;
  wire [N-1:0] now_high_ok;
  wire [N-1:0] prev_low_ok;
  wire [N-1:0] prev_high_ok;
  wire [N-1:0] now_link;
  wire [N-1:0] prev_link;
  wire [N-1:0] box_trial_low_ok;
  wire [N-1:0] box_trial_high_ok;
  wire [N-1:0] box_low_ok;
  wire [N-1:0] box_high_ok;
  wire [N-1:0] carried;
  wire [N-1:0] plain_link;

  // where each entry's extents fall relative to the pending candidate's trial
  wire [N-1:0] now_at_pending;
  wire [N-1:0] now_below_pending;
  wire [N-1:0] prev_below_pending;

  // last trial of each entry, for the sweep and the early close
  wire [N*MFB_TRIAL_W-1:0] last_trial;
  wire [N-1:0] sweep_mask;

  // update stage decisions
  wire [N-1:0] free_mask = ~valid_q;
  wire [N-1:0] alloc_onehot = lowest_bit(free_mask);
  wire alloc_any = |free_mask;
  wire alloc_waits = |(alloc_onehot & closing_q);
  wire link_any_s2 = |link_s2;
  wire link_many_s2 = at_least_two(link_s2);
  reg [N-1:0] merge_target_s2;
  wire [N-1:0] target_s2 = link_many_s2 ? merge_target_s2 : (link_any_s2 ? link_s2 : alloc_onehot);
  wire commit_s2 = cand_valid_s2 &&
      (link_many_s2 ? (hold_s2 == MERGE_LAT) : (link_any_s2 || (alloc_any && !alloc_waits)));
  wire s1_advance = cand_valid_s1 && (!cand_valid_s2 || commit_s2);

  // early close of a full table
  reg [MFB_OPEN_W-1:0] argmin_q;
  wire evict = cand_valid_s2 && !link_any_s2 && !alloc_any && (hold_s2 >= ARGMIN_LAT);
  wire [N-1:0] evict_onehot = evict ? ({{(N - 1) {1'b0}}, 1'b1} << argmin_q) : {N{1'b0}};

  // drain port
  wire [N-1:0] drain_onehot = lowest_bit(closing_q);
  wire drain_take = table_drain_valid && table_drain_ready;
  wire [N-1:0] drain_clear = drain_take ? drain_onehot : {N{1'b0}};

  assign table_drain_valid = |closing_q;
  assign table_drain_early = |(drain_onehot & early_q);
  assign table_cand_ready  = !cand_valid_s1 || s1_advance;
  assign table_pipe_empty  = !cand_valid_s1 && !cand_valid_s2;

  // Match terms
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_match
      wire [W-1:0] e = table_flat[entry*W+:W];
      wire [MFB_TRIAL_W-1:0] front = e[MFB_ENTRY_FRONT_LSB+:MFB_TRIAL_W];
      wire [MFB_LEVEL_W-1:0] entry_level_lo = e[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W];
      wire [MFB_LEVEL_W-1:0] entry_level_hi = e[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W];
      wire [MFB_TRIAL_W-1:0] box_trial_lo = e[MFB_ENTRY_BOX_TRIAL_LO_LSB+:MFB_TRIAL_W];
      wire [MFB_TRIAL_W-1:0] box_trial_hi = e[MFB_ENTRY_BOX_TRIAL_HI_LSB+:MFB_TRIAL_W];
      wire now_valid = e[MFB_ENTRY_NOW_VALID_BIT];
      wire prev_valid = e[MFB_ENTRY_PREV_VALID_BIT];

      assign level_low_ok[entry] = {1'b0, level_s1} + 1'b1 >= {1'b0, entry_level_lo};
      assign level_high_ok[entry] = {1'b0, level_s1} <= {1'b0, entry_level_hi} + 1'b1;
      assign now_low_ok[entry] = reach_low(time_s1, time_plus_s1, e[MFB_ENTRY_NOW_LO_LSB+:TW]);
      assign now_high_ok[entry] = reach_high(time_s1, time_minus_s1, e[MFB_ENTRY_NOW_HI_LSB+:TW]);
      assign prev_low_ok[entry] = reach_low(time_s1, time_plus_s1, e[MFB_ENTRY_PREV_LO_LSB+:TW]);
      assign prev_high_ok[entry] = reach_high(time_s1, time_minus_s1, e[MFB_ENTRY_PREV_HI_LSB+:TW]);
      assign now_link[entry] = now_valid && trial_near(
          {1'b0, front}, {1'b0, trial_s1}
      ) && now_low_ok[entry] && now_high_ok[entry];
      assign prev_link[entry] = prev_valid && trial_near(
          {1'b0, front} - 1'b1, {1'b0, trial_s1}
      ) && prev_low_ok[entry] && prev_high_ok[entry];
      assign carried[entry] = e[MFB_ENTRY_CARRIED_BIT];
      assign box_trial_low_ok[entry] = {1'b0, trial_s1} + 1'b1 >= {1'b0, box_trial_lo};
      assign box_trial_high_ok[entry] = {1'b0, trial_s1} <= {1'b0, box_trial_hi} + 1'b1;
      assign box_low_ok[entry] = reach_low(time_s1, time_plus_s1, e[MFB_ENTRY_BOX_TIME_LO_LSB+:TW]);
      assign box_high_ok[entry] = reach_high(
          time_s1, time_minus_s1, e[MFB_ENTRY_BOX_TIME_HI_LSB+:TW]
      );
      assign plain_link[entry] = valid_q[entry] && level_low_ok[entry] && level_high_ok[entry] &&
          (now_link[entry] || prev_link[entry] || (carried[entry] && box_trial_low_ok[entry] &&
          box_trial_high_ok[entry] && box_low_ok[entry] && box_high_ok[entry]));

      assign now_at_pending[entry] = now_valid && (front == trial_s2);
      assign now_below_pending[entry] = now_valid && ({1'b0, front} + 1'b1 == {1'b0, trial_s2});
      assign prev_below_pending[entry] = prev_valid && (front == trial_s2);

      assign last_trial[entry*MFB_TRIAL_W+:MFB_TRIAL_W] = !now_valid ? box_trial_hi :
          (carried[entry] && (box_trial_hi > front)) ? box_trial_hi : front;
      assign sweep_mask[entry] = table_sweep_valid && valid_q[entry] &&
          (table_sweep_all || (last_trial[entry*MFB_TRIAL_W+:MFB_TRIAL_W] < table_sweep_trial));
    end
  endgenerate

  // Forwarding of the pending update
  //
  // The entry that the pending candidate creates or extends is the union of the linked entries
  // and the candidate. A range test against a union is the OR of the tests against its parts,
  // so the terms above are gathered over the linked set instead of waiting for the union.
  wire [N-1:0] pending_set = link_s2;
  wire pend_level_low = ({1'b0, level_s1} + 1'b1 >= {1'b0, level_s2}) || |(pending_set & level_low_ok);
  wire pend_level_high = ({1'b0, level_s1} <= {1'b0, level_s2} + 1'b1) || |(pending_set & level_high_ok);
  wire pend_now_low = reach_low(
      time_s1, time_plus_s1, time_s2
  ) || |(pending_set & now_at_pending & now_low_ok);
  wire pend_now_high = reach_high(
      time_s1, time_minus_s1, time_s2
  ) || |(pending_set & now_at_pending & now_high_ok);
  wire pend_now = trial_near({1'b0, trial_s2}, {1'b0, trial_s1}) && pend_now_low && pend_now_high;
  wire pend_prev_valid = |(pending_set & (now_below_pending | prev_below_pending));
  wire pend_prev_low = |(pending_set & ((now_below_pending & now_low_ok) |
      (prev_below_pending & prev_low_ok)));
  wire pend_prev_high = |(pending_set & ((now_below_pending & now_high_ok) |
      (prev_below_pending & prev_high_ok)));
  wire pend_prev = pend_prev_valid && trial_near(
      {1'b0, trial_s2} - 1'b1, {1'b0, trial_s1}
  ) && pend_prev_low && pend_prev_high;
  wire [N-1:0] pending_carried = pending_set & carried;
  wire pend_box = |pending_carried && |(pending_carried & box_trial_low_ok) &&
      |(pending_carried & box_trial_high_ok) && |(pending_carried & box_low_ok) &&
      |(pending_carried & box_high_ok);
  wire pend_link = pend_level_low && pend_level_high && (pend_now || pend_prev || pend_box);

  wire [N-1:0] link_s1 = !cand_valid_s2 ? plain_link :
      ((plain_link & ~pending_set & ~target_s2) | (target_s2 & {N{pend_link}}));

  // Every entry aligned to the pending candidate's trial, for the merge tree and the single link
  wire [N*W-1:0] aligned_flat;

  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_align
      mfb_clus_align u_align (
          .align_trial    (trial_s2),
          .align_in_entry (table_flat[entry*W+:W]),
          .align_out_entry(aligned_flat[entry*W+:W])
      );
    end
  endgenerate

  // New entry value
  reg [W-1:0] single_aligned;
  wire merge_valid;
  wire [W-1:0] merge_entry;
  reg [W-1:0] cand_entry;
  wire new_valid;
  wire [W-1:0] new_entry;
  integer index;

  always @(*) begin
    single_aligned = {W{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      single_aligned = single_aligned | ({W{link_s2[index]}} & aligned_flat[index*W+:W]);
    end
  end

  mfb_clus_merge u_merge (
      .clk            (clk),
      .merge_mask     (link_s2),
      .merge_aligned  (aligned_flat),
      .merge_out_valid(merge_valid),
      .merge_out_entry(merge_entry)
  );

  always @(*) begin
    cand_entry = {W{1'b0}};
    cand_entry[MFB_ENTRY_BEST_LSB+:MFB_BEST_W] = cand_best_s2;
    cand_entry[MFB_ENTRY_COUNT_LSB+:MFB_CLUS_COUNT_W] = 1;
    cand_entry[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W] = trial_s2;
    cand_entry[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W] = trial_s2;
    cand_entry[MFB_ENTRY_LEVEL_LO_LSB+:MFB_LEVEL_W] = level_s2;
    cand_entry[MFB_ENTRY_LEVEL_HI_LSB+:MFB_LEVEL_W] = level_s2;
    cand_entry[MFB_ENTRY_TIME_LO_LSB+:TW] = time_s2;
    cand_entry[MFB_ENTRY_TIME_HI_LSB+:TW] = time_s2;
    cand_entry[MFB_ENTRY_FRONT_LSB+:MFB_TRIAL_W] = trial_s2;
    cand_entry[MFB_ENTRY_NOW_VALID_BIT] = 1'b1;
    cand_entry[MFB_ENTRY_NOW_LO_LSB+:TW] = time_s2;
    cand_entry[MFB_ENTRY_NOW_HI_LSB+:TW] = time_s2;
  end

  mfb_clus_union u_union (
      .union_a_valid(link_many_s2 ? merge_valid : link_any_s2),
      .union_a_entry(link_many_s2 ? merge_entry : single_aligned),
      .union_b_valid(1'b1),
      .union_b_entry(cand_entry),
      .union_y_valid(new_valid),
      .union_y_entry(new_entry)
  );

  // Carried entries come back with their ranges as the box and an empty frontier
  reg [W-1:0] load_entry;
  always @(*) begin
    load_entry = {W{1'b0}};
    load_entry[0+:MFB_CARRY_W] = table_load_word;
    load_entry[MFB_ENTRY_CARRIED_BIT] = 1'b1;
    load_entry[MFB_ENTRY_BOX_TRIAL_LO_LSB+:MFB_TRIAL_W] =
        table_load_word[MFB_ENTRY_TRIAL_LO_LSB+:MFB_TRIAL_W];
    load_entry[MFB_ENTRY_BOX_TRIAL_HI_LSB+:MFB_TRIAL_W] =
        table_load_word[MFB_ENTRY_TRIAL_HI_LSB+:MFB_TRIAL_W];
    load_entry[MFB_ENTRY_BOX_TIME_LO_LSB+:TW] = table_load_word[MFB_ENTRY_TIME_LO_LSB+:TW];
    load_entry[MFB_ENTRY_BOX_TIME_HI_LSB+:TW] = table_load_word[MFB_ENTRY_TIME_HI_LSB+:TW];
  end

  wire [N-1:0] load_onehot = table_load_valid ?
      ({{(N - 1) {1'b0}}, 1'b1} << table_load_index) : {N{1'b0}};
  wire [N-1:0] commit_target = (commit_s2 && new_valid) ? target_s2 : {N{1'b0}};
  wire [N-1:0] commit_free = commit_s2 ? (link_s2 & ~target_s2) : {N{1'b0}};

  // Entry storage
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_entry
      reg [W-1:0] entry_q;

      // No reset, because valid_q says which entries hold anything
      always @(posedge clk) begin
        if (load_onehot[entry]) begin
          entry_q <= load_entry;
        end else if (commit_target[entry]) begin
          entry_q <= new_entry;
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
      early_q   <= {N{1'b0}};
    end else begin
      valid_q <= (valid_q & ~commit_free & ~sweep_mask & ~evict_onehot) | commit_target | load_onehot;
      closing_q <= (closing_q & ~drain_clear) | sweep_mask | evict_onehot;
      early_q <= (early_q & ~drain_clear) | evict_onehot;
    end
  end

  // Drain mux
  always @(*) begin
    table_drain_entry = {W{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      table_drain_entry = table_drain_entry | ({W{drain_onehot[index]}} & table_flat[index*W+:W]);
    end
  end

  // Match and update stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_s1 <= 1'b0;
      cand_valid_s2 <= 1'b0;
      hold_s2 <= {HOLD_W{1'b0}};
    end else begin
      if (table_cand_valid && table_cand_ready) begin
        cand_valid_s1 <= 1'b1;
      end else if (s1_advance) begin
        cand_valid_s1 <= 1'b0;
      end

      if (s1_advance) begin
        cand_valid_s2 <= 1'b1;
      end else if (commit_s2) begin
        cand_valid_s2 <= 1'b0;
      end

      if (s1_advance) begin
        hold_s2 <= {HOLD_W{1'b0}};
      end else if (cand_valid_s2 && (hold_s2 != {HOLD_W{1'b1}})) begin
        hold_s2 <= hold_s2 + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (table_cand_valid && table_cand_ready) begin
      cand_best_s1  <= table_cand_best;
      time_plus_s1  <= cand_time + {{(TW - MFB_LINK_W) {1'b0}}, table_link};
      time_minus_s1 <= cand_time - {{(TW - MFB_LINK_W) {1'b0}}, table_link} - 1'b1;
    end
    if (s1_advance) begin
      cand_best_s2 <= cand_best_s1;
      link_s2 <= link_s1;
    end

    // The merge target is needed only after the tree, so it is taken off the link path
    merge_target_s2 <= lowest_bit(link_s2);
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
