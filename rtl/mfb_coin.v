// Cross-beam coincidence between top-K and the ring writer. An arriving list is taken into the
// compare registers and runs a pass over the key store, one key a clock, after which its keys are
// appended and its triggers leave. Lists are then judged in arrival order as the other beams'
// latest set indices allow, and stream from the record store to the ring writer once judged.
// With the mode off, lists pass through the emitter's two-entry output queue unchanged.
module mfb_coin (
    clk,
    rst_n,
    regs_coin_mode,
    regs_coin_veto,
    regs_coin_time,
    regs_coin_trial,
    regs_coin_beams,
    regs_active_beams,
    regs_idle,
    regs_coin_drain,
    topk_lst_valid,
    topk_lst_ready,
    topk_lst_rec,
    topk_lst_first,
    topk_lst_last,
    coin_lst_valid,
    coin_lst_ready,
    coin_lst_rec,
    coin_lst_first,
    coin_lst_last,
    coin_trg_valid,
    coin_trg_rec,
    coin_trg_bank,
    coin_trg_veto,
    coin_cnt_flag,
    coin_cnt_drop,
    coin_cnt_partial,
    coin_idle
);

  `include "mfb_defs.vh"
  `include "mfb_coin_key.vh"

  input wire clk;
  input wire rst_n;

  // Configuration
  input wire [1:0] regs_coin_mode;
  input wire regs_coin_veto;
  input wire [MFB_COIN_TIME_W-1:0] regs_coin_time;
  input wire [MFB_COIN_TRIAL_W-1:0] regs_coin_trial;
  input wire [MFB_COIN_BEAMS_W-1:0] regs_coin_beams;
  input wire [MFB_COIN_BEAMS_W-1:0] regs_active_beams;
  input wire regs_idle;
  input wire regs_coin_drain;

  // Lists from top-K
  input wire topk_lst_valid;
  output wire topk_lst_ready;
  input wire [MFB_REC_W-1:0] topk_lst_rec;
  input wire topk_lst_first;
  input wire topk_lst_last;

  // Lists to the ring writer
  output wire coin_lst_valid;
  input wire coin_lst_ready;
  output wire [MFB_REC_W-1:0] coin_lst_rec;
  output wire coin_lst_first;
  output wire coin_lst_last;

  // Triggers of the arriving list
  output wire coin_trg_valid;
  output wire [MFB_TRIG_W-1:0] coin_trg_rec;
  output wire coin_trg_bank;
  output wire coin_trg_veto;

  // Counter events and status
  output wire [MFB_COIN_COUNT_W-1:0] coin_cnt_flag;
  output wire [MFB_COIN_COUNT_W-1:0] coin_cnt_drop;
  output wire coin_cnt_partial;
  output wire coin_idle;

  localparam K = MFB_TOPK;
  localparam FLAG_W = MFB_COIN_MASK_W + 1;
  localparam TIME_W = MFB_COIN_KEY_TIME_W;
  localparam HALF_W = MFB_INDEX_W / 2;
  localparam N_W = MFB_COIN_N_W;
  localparam REC_IDX_W = (K > 1) ? $clog2(K) : 1;
  localparam KEY_PTR_W = MFB_KEY_PTR_W;
  localparam REC_PTR_W = MFB_REC_PTR_W;
  localparam LIST_PTR_W = MFB_LIST_PTR_W;
  localparam [KEY_PTR_W:0] KEYS = MFB_COIN_KEYS;
  localparam [REC_PTR_W:0] RECS = MFB_COIN_RECS;
  localparam [LIST_PTR_W:0] LISTS = MFB_COIN_LISTS;
  localparam [REC_PTR_W-1:0] LAST_SLOT = MFB_COIN_RECS - 1;
  localparam REC_SLOTS = 1 << REC_PTR_W;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PASS = 4'd1;
  localparam [3:0] ST_FREE = 4'd2;
  localparam [3:0] ST_EVICT = 4'd3;
  localparam [3:0] ST_APPEND = 4'd4;
  localparam [3:0] ST_LATEST = 4'd5;
  localparam [3:0] ST_JUDGE_LOAD = 4'd6;
  localparam [3:0] ST_JUDGE_CMP = 4'd7;
  localparam [3:0] ST_JUDGE_RULE = 4'd8;
  localparam [3:0] ST_JUDGE_READ = 4'd9;
  localparam [3:0] ST_JUDGE_DONE = 4'd10;
  localparam [3:0] ST_ROOM = 4'd11;
  localparam [3:0] ST_STORE = 4'd12;

  integer rec;
  integer beam;

  function [3:0] mask_count;
    input [MFB_COIN_MASK_W-1:0] mask;
    integer bit_index;
    begin
      mask_count = 4'd0;
      for (bit_index = 0; bit_index < MFB_COIN_MASK_W; bit_index = bit_index + 1) begin
        mask_count = mask_count + {3'd0, mask[bit_index]};
      end
    end
  endfunction

  // The mode only changes while idle, so a registered copy steers the ports
  reg coin_on;
  reg coin_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coin_on   <= 1'b0;
      coin_drop <= 1'b0;
    end else begin
      coin_on   <= (regs_coin_mode != MFB_COIN_MODE_OFF);
      coin_drop <= (regs_coin_mode == MFB_COIN_MODE_DROP);
    end
  end

  // Ports open one clock after reset
  reg coin_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coin_live <= 1'b0;
    end else begin
      coin_live <= 1'b1;
    end
  end

  // Active beams as a mask, registered because ACTIVE only changes while idle
  reg [MFB_BEAMS-1:0] active;

  always @(posedge clk) begin
    for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
      active[beam] <= beam < regs_active_beams;
    end
  end

  // ------------------------------------------------------------------
  // Compare registers
  // ------------------------------------------------------------------

  reg [3:0] coin_state;
  reg intake_open;
  reg cmp_open;
  reg cmp_held;
  reg [MFB_REC_W-1:0] cmp_header;
  reg [MFB_REC_W-1:0] cmp_rec[0:K-1];
  reg [MFB_COIN_MASK_W-1:0] cmp_mask[0:K-1];
  reg [N_W-1:0] cmp_count;
  reg [N_W:0] step;

  wire store_finish = (step == {1'b0, cmp_count});

  wire intake_take = topk_lst_valid && coin_on && intake_open;
  wire intake_first = intake_take && topk_lst_first;
  wire intake_record = intake_take && !topk_lst_first && cmp_open && (cmp_count != K[N_W-1:0]);
  wire intake_last = intake_take && topk_lst_last;
  wire cmp_release = (coin_state == ST_STORE) && store_finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_open <= 1'b0;
      cmp_open <= 1'b0;
      cmp_held <= 1'b0;
      cmp_count <= {N_W{1'b0}};
    end else begin
      intake_open <= !((cmp_held || intake_last) && !cmp_release);
      if (intake_last) begin
        cmp_held <= 1'b1;
        cmp_open <= 1'b0;
      end else if (intake_first) begin
        cmp_open <= 1'b1;
      end else if (cmp_release) begin
        cmp_held <= 1'b0;
      end
      if (intake_first) begin
        cmp_count <= {N_W{1'b0}};
      end else if (intake_record) begin
        cmp_count <= cmp_count + 1'b1;
      end
    end
  end

  // Masks collect the beams of coinciding keys during the pass
  wire pass_hit_valid;
  wire [K-1:0] pass_hit;
  wire [MFB_BEAM_W-1:0] pass_hit_beam;
  wire [MFB_COIN_MASK_W-1:0] hit_bit = {{(MFB_COIN_MASK_W - 1) {1'b0}}, 1'b1} << pass_hit_beam;

  always @(posedge clk) begin
    if (intake_first) begin
      cmp_header <= topk_lst_rec;
    end
    for (rec = 0; rec < K; rec = rec + 1) begin
      if (intake_record && (cmp_count == rec[N_W-1:0])) begin
        cmp_rec[rec] <= topk_lst_rec;
      end
      if (intake_first) begin
        cmp_mask[rec] <= {MFB_COIN_MASK_W{1'b0}};
      end else if (pass_hit_valid && pass_hit[rec]) begin
        cmp_mask[rec] <= cmp_mask[rec] | hit_bit;
      end
    end
  end

  wire [MFB_INDEX_W-1:0] cmp_index = cmp_header[MFB_LH_INDEX_LSB+:MFB_INDEX_W];
  wire [MFB_BEAM_W-1:0] cmp_beam = cmp_header[MFB_LH_BEAM_LSB+:MFB_BEAM_W];

  // Fields of the held records for the pass
  reg [K*TIME_W-1:0] cmp_time_flat;
  reg [K*MFB_TRIAL_W-1:0] cmp_lo_flat;
  reg [K*MFB_TRIAL_W-1:0] cmp_hi_flat;
  reg [K-1:0] cmp_valid;

  always @(*) begin
    for (rec = 0; rec < K; rec = rec + 1) begin
      cmp_time_flat[rec*TIME_W+:TIME_W] = cmp_rec[rec][MFB_CR_TOA_INT_LSB+:TIME_W];
      cmp_lo_flat[rec*MFB_TRIAL_W+:MFB_TRIAL_W] = cmp_rec[rec][MFB_CR_TRIAL_LO_LSB+:MFB_TRIAL_W];
      cmp_hi_flat[rec*MFB_TRIAL_W+:MFB_TRIAL_W] = cmp_rec[rec][MFB_CR_TRIAL_HI_LSB+:MFB_TRIAL_W];
      cmp_valid[rec] = rec < cmp_count;
    end
  end

  // ------------------------------------------------------------------
  // Latest set index of every beam
  // ------------------------------------------------------------------

  reg [MFB_INDEX_W-1:0] latest[0:MFB_BEAMS-1];
  reg [MFB_BEAMS-1:0] latest_valid;
  reg [MFB_BEAMS*MFB_INDEX_W-1:0] latest_flat;

  always @(*) begin
    for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
      latest_flat[beam*MFB_INDEX_W+:MFB_INDEX_W] = latest[beam];
    end
  end

  // ------------------------------------------------------------------
  // Key store and list queue state
  // ------------------------------------------------------------------

  reg [KEY_PTR_W-1:0] key_head;
  reg [KEY_PTR_W:0] key_count;
  reg [KEY_PTR_W-1:0] key_cursor;
  reg [KEY_PTR_W:0] key_left;
  reg key_read_q;
  reg [KEY_PTR_W:0] prefix_count;
  reg prefix_open;

  reg [REC_PTR_W-1:0] list_rec_base[0:MFB_COIN_LISTS-1];
  reg [N_W-1:0] list_count[0:MFB_COIN_LISTS-1];
  reg [KEY_PTR_W-1:0] list_key_base[0:MFB_COIN_LISTS-1];
  reg [MFB_INDEX_W-1:0] list_index[0:MFB_COIN_LISTS-1];
  reg [MFB_BEAM_W-1:0] list_beam[0:MFB_COIN_LISTS-1];
  reg [N_W-1:0] list_flagged[0:MFB_COIN_LISTS-1];
  reg list_partial[0:MFB_COIN_LISTS-1];

  reg [LIST_PTR_W-1:0] list_head;
  reg [LIST_PTR_W-1:0] list_judge;
  reg [LIST_PTR_W-1:0] list_tail;
  reg [LIST_PTR_W:0] lists_judged;
  reg [LIST_PTR_W:0] lists_waiting;
  reg [REC_PTR_W:0] recs_waiting;
  reg [REC_PTR_W:0] recs_used;
  reg [REC_PTR_W-1:0] rec_tail;
  reg [KEY_PTR_W-1:0] new_key_base;

  wire [LIST_PTR_W:0] lists_stored = lists_judged + lists_waiting;
  wire [KEY_PTR_W-1:0] key_tail = key_head + key_count[KEY_PTR_W-1:0];

  // Keys before the oldest list not yet judged may be freed, the others never
  wire [KEY_PTR_W-1:0] waiting_keys_at = list_key_base[list_judge] - key_head;
  wire [KEY_PTR_W:0] key_free_limit = (lists_waiting != {(LIST_PTR_W + 1) {1'b0}}) ?
      {1'b0, waiting_keys_at} : key_count;
  // The limit is registered during the pass, because its inputs stay put until the pass ends
  reg [KEY_PTR_W:0] key_free_limit_q;

  always @(posedge clk) begin
    key_free_limit_q <= key_free_limit;
  end

  wire [KEY_PTR_W:0] key_free = (prefix_count < key_free_limit_q) ? prefix_count : key_free_limit_q;

  wire [KEY_PTR_W+1:0] key_need = {1'b0, key_count} + {{(KEY_PTR_W + 1 - N_W) {1'b0}}, cmp_count};
  wire key_evict = key_need > {1'b0, KEYS};
  // The store size is a power of two, so the excess is the low part of the need
  wire [KEY_PTR_W-1:0] key_excess = key_need[KEY_PTR_W-1:0];

  // ------------------------------------------------------------------
  // Judgement state
  // ------------------------------------------------------------------

  reg judge_pending;
  reg [MFB_INDEX_W-1:0] judge_index;
  reg [MFB_BEAM_W-1:0] judge_beam;
  reg [N_W-1:0] judge_count;
  reg [KEY_PTR_W-1:0] judge_key;
  reg [REC_PTR_W-1:0] judge_slot;
  reg [MFB_BEAMS-1:0] judge_lo_reached;
  reg [MFB_BEAMS-1:0] judge_hi_above;
  reg [MFB_BEAMS-1:0] judge_hi_equal;
  reg judge_partial;
  reg [N_W-1:0] judge_flagged;
  reg judge_fetch_q;
  reg judge_mask_valid;
  reg [MFB_COIN_MASK_W-1:0] judge_mask;
  reg [REC_PTR_W-1:0] judge_fetch_slot;
  reg [REC_PTR_W-1:0] judge_mask_slot;

  // The rule holds when every other active beam has reached the list's set index
  reg judge_rule;

  always @(*) begin
    judge_rule = 1'b1;
    for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
      if (active[beam] && (beam[MFB_BEAM_W-1:0] != judge_beam) && !(latest_valid[beam] &&
          (judge_hi_above[beam] || (judge_hi_equal[beam] && judge_lo_reached[beam])))) begin
        judge_rule = 1'b0;
      end
    end
  end

  // The arriving list must fit beside the lists not yet judged
  wire [REC_PTR_W+1:0] recs_wanted = {1'b0, recs_waiting} +
      {{(REC_PTR_W + 2 - N_W) {1'b0}}, cmp_count} + 1'b1;
  wire judge_force = judge_pending && ((recs_wanted > {1'b0, RECS}) || (lists_waiting >= LISTS));
  wire judge_now = judge_rule || regs_coin_drain || judge_force;

  wire [REC_PTR_W:0] recs_room = RECS - recs_used;
  wire store_room = (recs_room > {{(REC_PTR_W + 1 - N_W) {1'b0}}, cmp_count}) && (lists_stored < LISTS);

  wire judge_busy = judge_fetch_q || judge_mask_valid;
  wire [REC_PTR_W-1:0] judge_slot_next = (judge_slot == LAST_SLOT) ? {REC_PTR_W{1'b0}} :
      judge_slot + 1'b1;
  wire [REC_PTR_W-1:0] rec_tail_next = (rec_tail == LAST_SLOT) ? {REC_PTR_W{1'b0}} :
      rec_tail + 1'b1;
  wire judge_flag = mask_count(judge_mask) >= regs_coin_beams;

  // ------------------------------------------------------------------
  // Pass, append, judge and store sequence
  // ------------------------------------------------------------------

  wire pass_busy;
  wire pass_expired;
  wire pass_wb_valid;
  wire [KEY_PTR_W-1:0] pass_wb_addr;
  wire [MFB_KEY_W-1:0] pass_wb_key;
  wire [MFB_KEY_W-1:0] key_rdata;

  wire key_read = ((coin_state == ST_PASS) || (coin_state == ST_JUDGE_READ)) &&
      (key_left != {(KEY_PTR_W + 1) {1'b0}});
  wire pass_drained = !key_read && !key_read_q && !pass_busy && !pass_hit_valid && !pass_wb_valid;
  wire emit_done;

  reg append_we;
  reg [KEY_PTR_W-1:0] append_addr;
  reg [MFB_KEY_W-1:0] append_key;
  reg store_we;
  reg [REC_PTR_W-1:0] store_addr;
  reg [MFB_REC_W-1:0] store_rec;
  reg mask_we;
  reg [REC_PTR_W-1:0] mask_addr;
  reg [FLAG_W-1:0] mask_data;
  reg trg_valid;
  reg [MFB_TRIG_W-1:0] trg_rec;
  reg trg_bank;
  reg trg_veto;
  reg [MFB_COIN_COUNT_W-1:0] cnt_flag;
  reg [MFB_COIN_COUNT_W-1:0] cnt_drop;
  reg cnt_partial;

  // Events for the checkers: a pass ends when the list's beam takes its latest index
  wire coin_pass_end = (coin_state == ST_LATEST) && !append_we;
  wire coin_judge_end = (coin_state == ST_JUDGE_DONE);
  wire latest_clear = (coin_state == ST_IDLE) && !cmp_held && regs_idle &&
      !(regs_coin_drain && (lists_waiting != {(LIST_PTR_W + 1) {1'b0}}));

  wire [REC_IDX_W-1:0] step_index = step[REC_IDX_W-1:0];
  wire [REC_IDX_W-1:0] store_index = step_index - 1'b1;
  wire [N_W-1:0] emit_count = list_count[list_head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coin_state <= ST_IDLE;
      key_head <= {KEY_PTR_W{1'b0}};
      key_count <= {(KEY_PTR_W + 1) {1'b0}};
      key_cursor <= {KEY_PTR_W{1'b0}};
      key_left <= {(KEY_PTR_W + 1) {1'b0}};
      key_read_q <= 1'b0;
      prefix_count <= {(KEY_PTR_W + 1) {1'b0}};
      prefix_open <= 1'b0;
      step <= {(N_W + 1) {1'b0}};
      latest_valid <= {MFB_BEAMS{1'b0}};
      list_head <= {LIST_PTR_W{1'b0}};
      list_judge <= {LIST_PTR_W{1'b0}};
      list_tail <= {LIST_PTR_W{1'b0}};
      lists_judged <= {(LIST_PTR_W + 1) {1'b0}};
      lists_waiting <= {(LIST_PTR_W + 1) {1'b0}};
      recs_waiting <= {(REC_PTR_W + 1) {1'b0}};
      recs_used <= {(REC_PTR_W + 1) {1'b0}};
      rec_tail <= {REC_PTR_W{1'b0}};
      judge_pending <= 1'b0;
      judge_partial <= 1'b0;
      judge_flagged <= {N_W{1'b0}};
      judge_fetch_q <= 1'b0;
      judge_mask_valid <= 1'b0;
      append_we <= 1'b0;
      store_we <= 1'b0;
      mask_we <= 1'b0;
      trg_valid <= 1'b0;
      cnt_flag <= {MFB_COIN_COUNT_W{1'b0}};
      cnt_drop <= {MFB_COIN_COUNT_W{1'b0}};
      cnt_partial <= 1'b0;
    end else begin
      append_we <= 1'b0;
      store_we <= 1'b0;
      mask_we <= 1'b0;
      trg_valid <= 1'b0;
      cnt_flag <= {MFB_COIN_COUNT_W{1'b0}};
      cnt_drop <= {MFB_COIN_COUNT_W{1'b0}};
      cnt_partial <= 1'b0;
      key_read_q <= key_read && (coin_state == ST_PASS);
      judge_fetch_q <= key_read && (coin_state == ST_JUDGE_READ);
      judge_mask_valid <= judge_fetch_q;

      // Key reads step through the store from the oldest
      if (key_read) begin
        key_cursor <= key_cursor + 1'b1;
        key_left   <= key_left - 1'b1;
      end

      // Expired keys at the oldest end
      if (pass_hit_valid && prefix_open) begin
        if (pass_expired) begin
          prefix_count <= prefix_count + 1'b1;
        end else begin
          prefix_open <= 1'b0;
        end
      end

      // Judged masks, written beside the records
      if (judge_mask_valid) begin
        mask_we   <= 1'b1;
        mask_addr <= judge_mask_slot;
        mask_data <= {judge_flag, judge_mask};
        if (judge_flag) begin
          judge_flagged <= judge_flagged + 1'b1;
        end
      end

      // Emitted lists leave the store
      if (emit_done) begin
        list_head <= list_head + 1'b1;
        recs_used <= recs_used - {{(REC_PTR_W - N_W) {1'b0}}, emit_count} - 1'b1;
      end

      case (coin_state)
        ST_IDLE: begin
          if (cmp_held) begin
            coin_state <= ST_PASS;
            key_cursor <= key_head;
            key_left <= key_count;
            prefix_count <= {(KEY_PTR_W + 1) {1'b0}};
            prefix_open <= 1'b1;
          end else if (regs_coin_drain && (lists_waiting != {(LIST_PTR_W + 1) {1'b0}})) begin
            coin_state <= ST_JUDGE_LOAD;
            judge_pending <= 1'b0;
          end else if (latest_clear) begin
            key_head <= {KEY_PTR_W{1'b0}};
            key_count <= {(KEY_PTR_W + 1) {1'b0}};
            latest_valid <= {MFB_BEAMS{1'b0}};
          end
        end

        ST_PASS: begin
          if (pass_drained) begin
            coin_state <= ST_FREE;
          end
        end

        ST_FREE: begin
          key_head   <= key_head + key_free[KEY_PTR_W-1:0];
          key_count  <= key_count - key_free;
          coin_state <= ST_EVICT;
        end

        ST_EVICT: begin
          if (key_evict) begin
            key_head  <= key_head + key_excess;
            key_count <= KEYS - {{(KEY_PTR_W + 1 - N_W) {1'b0}}, cmp_count};
          end
          step <= {(N_W + 1) {1'b0}};
          coin_state <= ST_APPEND;
        end

        // Keys go in with their masks, and the triggers leave in list order
        ST_APPEND: begin
          if (step == {1'b0, cmp_count}) begin
            new_key_base <= key_tail;
            key_count <= key_count + {{(KEY_PTR_W + 1 - N_W) {1'b0}}, cmp_count};
            coin_state <= ST_LATEST;
          end else begin
            append_we <= 1'b1;
            append_addr <= key_tail + {{(KEY_PTR_W - N_W) {1'b0}}, step_index};
            append_key <= {
              1'b0,
              cmp_mask[step_index],
              cmp_rec[step_index][MFB_CR_TRIAL_HI_LSB+:MFB_TRIAL_W],
              cmp_rec[step_index][MFB_CR_TRIAL_LO_LSB+:MFB_TRIAL_W],
              cmp_rec[step_index][MFB_CR_TOA_INT_LSB+:TIME_W],
              cmp_index,
              cmp_beam
            };
            trg_valid <= 1'b1;
            trg_rec <= cmp_rec[step_index][MFB_TRIG_W-1:0];
            trg_bank <= cmp_header[MFB_LH_CBANK_BIT];
            trg_veto <= regs_coin_veto && (mask_count(cmp_mask[step_index]) >= regs_coin_beams);
            step <= step + 1'b1;
          end
        end

        // The beam's latest index moves once every key write of the pass has landed
        ST_LATEST: begin
          if (coin_pass_end) begin
            for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
              if (cmp_beam == beam[MFB_BEAM_W-1:0]) begin
                latest[beam] <= cmp_index;
                latest_valid[beam] <= 1'b1;
              end
            end
            judge_pending <= 1'b1;
            coin_state <= ST_JUDGE_LOAD;
          end
        end

        ST_JUDGE_LOAD: begin
          if (lists_waiting == {(LIST_PTR_W + 1) {1'b0}}) begin
            coin_state <= judge_pending ? ST_ROOM : ST_IDLE;
          end else begin
            judge_index <= list_index[list_judge];
            judge_beam  <= list_beam[list_judge];
            judge_count <= list_count[list_judge];
            judge_key   <= list_key_base[list_judge];
            judge_slot  <= list_rec_base[list_judge];
            coin_state  <= ST_JUDGE_CMP;
          end
        end

        ST_JUDGE_CMP: begin
          for (beam = 0; beam < MFB_BEAMS; beam = beam + 1) begin
            judge_lo_reached[beam] <= latest[beam][HALF_W-1:0] >= judge_index[HALF_W-1:0];
            judge_hi_above[beam] <= latest[beam][MFB_INDEX_W-1:HALF_W] >
                judge_index[MFB_INDEX_W-1:HALF_W];
            judge_hi_equal[beam] <= latest[beam][MFB_INDEX_W-1:HALF_W] ==
                judge_index[MFB_INDEX_W-1:HALF_W];
          end
          coin_state <= ST_JUDGE_RULE;
        end

        ST_JUDGE_RULE: begin
          if (judge_now) begin
            judge_partial <= !judge_rule;
            judge_flagged <= {N_W{1'b0}};
            key_cursor <= judge_key;
            key_left <= {{(KEY_PTR_W + 1 - N_W) {1'b0}}, judge_count};
            judge_slot <= judge_slot_next;
            coin_state <= ST_JUDGE_READ;
          end else begin
            coin_state <= judge_pending ? ST_ROOM : ST_IDLE;
          end
        end

        ST_JUDGE_READ: begin
          if (key_read) begin
            judge_slot <= judge_slot_next;
          end
          if (!key_read && !judge_busy && !mask_we) begin
            coin_state <= ST_JUDGE_DONE;
          end
        end

        ST_JUDGE_DONE: begin
          list_flagged[list_judge] <= judge_flagged;
          list_partial[list_judge] <= judge_partial;
          list_judge <= list_judge + 1'b1;
          lists_waiting <= lists_waiting - 1'b1;
          recs_waiting <= recs_waiting - {{(REC_PTR_W + 1 - N_W) {1'b0}}, judge_count} - 1'b1;
          cnt_flag <= {{(MFB_COIN_COUNT_W - N_W) {1'b0}}, judge_flagged};
          cnt_drop <= coin_drop ? {{(MFB_COIN_COUNT_W - N_W) {1'b0}}, judge_flagged} :
              {MFB_COIN_COUNT_W{1'b0}};
          cnt_partial <= judge_partial;
          coin_state <= ST_JUDGE_LOAD;
        end

        // The list waits for the ring writer to free the room it needs
        ST_ROOM: begin
          if (store_room) begin
            list_rec_base[list_tail] <= rec_tail;
            list_count[list_tail] <= cmp_count;
            list_key_base[list_tail] <= new_key_base;
            list_index[list_tail] <= cmp_index;
            list_beam[list_tail] <= cmp_beam;
            step <= {(N_W + 1) {1'b0}};
            coin_state <= ST_STORE;
          end
        end

        ST_STORE: begin
          store_we <= 1'b1;
          store_addr <= rec_tail;
          store_rec <= (step == {(N_W + 1) {1'b0}}) ? cmp_header : cmp_rec[store_index];
          rec_tail <= rec_tail_next;
          step <= step + 1'b1;
          if (store_finish) begin
            list_tail <= list_tail + 1'b1;
            lists_waiting <= lists_waiting + 1'b1;
            recs_waiting <= recs_waiting + {{(REC_PTR_W + 1 - N_W) {1'b0}}, cmp_count} + 1'b1;
            judge_pending <= 1'b0;
            coin_state <= ST_JUDGE_LOAD;
          end
        end

        default: coin_state <= ST_IDLE;
      endcase

      // Room is taken when the list enters, and given back as the emitter reads it
      if ((coin_state == ST_ROOM) && store_room) begin
        recs_used <= recs_used + {{(REC_PTR_W + 1 - N_W) {1'b0}}, cmp_count} + 1'b1 -
            (emit_done ? {{(REC_PTR_W + 1 - N_W) {1'b0}}, emit_count} + 1'b1 :
            {(REC_PTR_W + 1) {1'b0}});
      end
      if (coin_judge_end) begin
        lists_judged <= lists_judged + 1'b1 - {{LIST_PTR_W{1'b0}}, emit_done};
      end else if (emit_done) begin
        lists_judged <= lists_judged - 1'b1;
      end
    end
  end

  // Judged records and their slots in the mask store
  always @(posedge clk) begin
    if (key_read && (coin_state == ST_JUDGE_READ)) begin
      judge_fetch_slot <= judge_slot;
    end
    if (judge_fetch_q) begin
      judge_mask <= key_rdata[MFB_KEY_MASK_LSB+:MFB_COIN_MASK_W];
      judge_mask_slot <= judge_fetch_slot;
    end
  end

  // ------------------------------------------------------------------
  // Stores
  // ------------------------------------------------------------------

  wire key_we = pass_wb_valid || append_we;
  wire [KEY_PTR_W-1:0] key_waddr = pass_wb_valid ? pass_wb_addr : append_addr;
  wire [MFB_KEY_W-1:0] key_wdata = pass_wb_valid ? pass_wb_key : append_key;
  reg [KEY_PTR_W-1:0] key_read_addr_q;

  always @(posedge clk) begin
    key_read_addr_q <= key_cursor;
  end

  mfb_ram_1r1w #(
      .WIDTH (MFB_KEY_W),
      .DEPTH (MFB_COIN_KEYS),
      .ADDR_W(KEY_PTR_W)
  ) u_key_store (
      .clk      (clk),
      .ram_we   (key_we),
      .ram_waddr(key_waddr),
      .ram_wdata(key_wdata),
      .ram_re   (key_read),
      .ram_raddr(key_cursor),
      .ram_rdata(key_rdata)
  );

  mfb_coin_pass u_pass (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_coin_time   (regs_coin_time),
      .regs_coin_trial  (regs_coin_trial),
      .pass_key_valid   (key_read_q),
      .pass_key         (key_rdata),
      .pass_key_addr    (key_read_addr_q),
      .pass_beam        (cmp_beam),
      .pass_index       (cmp_index),
      .pass_rec_time    (cmp_time_flat),
      .pass_rec_lo      (cmp_lo_flat),
      .pass_rec_hi      (cmp_hi_flat),
      .pass_rec_valid   (cmp_valid),
      .pass_latest      (latest_flat),
      .pass_latest_valid(latest_valid),
      .pass_active      (active),
      .pass_hit_valid   (pass_hit_valid),
      .pass_hit         (pass_hit),
      .pass_hit_beam    (pass_hit_beam),
      .pass_expired     (pass_expired),
      .pass_wb_valid    (pass_wb_valid),
      .pass_wb_addr     (pass_wb_addr),
      .pass_wb_key      (pass_wb_key),
      .pass_busy        (pass_busy)
  );

  wire emit_rd_en;
  wire [REC_PTR_W-1:0] emit_rd_addr;
  wire [MFB_REC_W-1:0] emit_rd_rec;
  wire [FLAG_W-1:0] emit_rd_mask;

  // The record and mask stores are built a power of two deep, so that no read can pass the
  // end of the array in synthesis. The slots above MFB_COIN_RECS are never used.
  mfb_ram_1r1w #(
      .WIDTH (MFB_REC_W),
      .DEPTH (REC_SLOTS),
      .ADDR_W(REC_PTR_W)
  ) u_record_store (
      .clk      (clk),
      .ram_we   (store_we),
      .ram_waddr(store_addr),
      .ram_wdata(store_rec),
      .ram_re   (emit_rd_en),
      .ram_raddr(emit_rd_addr),
      .ram_rdata(emit_rd_rec)
  );

  mfb_ram_1r1w #(
      .WIDTH (FLAG_W),
      .DEPTH (REC_SLOTS),
      .ADDR_W(REC_PTR_W)
  ) u_mask_store (
      .clk      (clk),
      .ram_we   (mask_we),
      .ram_waddr(mask_addr),
      .ram_wdata(mask_data),
      .ram_re   (emit_rd_en),
      .ram_raddr(emit_rd_addr),
      .ram_rdata(emit_rd_mask)
  );

  // ------------------------------------------------------------------
  // Emission of judged lists
  // ------------------------------------------------------------------

  wire emit_idle;
  wire bypass_ready;

  mfb_coin_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .emit_drop        (coin_drop),
      .emit_ready       (lists_judged != {(LIST_PTR_W + 1) {1'b0}}),
      .emit_base        (list_rec_base[list_head]),
      .emit_count       (emit_count),
      .emit_flagged     (list_flagged[list_head]),
      .emit_partial     (list_partial[list_head]),
      .emit_done        (emit_done),
      .emit_rd_en       (emit_rd_en),
      .emit_rd_addr     (emit_rd_addr),
      .emit_rd_rec      (emit_rd_rec),
      .emit_rd_mask     (emit_rd_mask),
      .emit_bypass_valid(topk_lst_valid && coin_live && !coin_on),
      .emit_bypass_ready(bypass_ready),
      .emit_bypass_beat ({topk_lst_first, topk_lst_last, topk_lst_rec}),
      .coin_lst_valid   (coin_lst_valid),
      .coin_lst_ready   (coin_lst_ready),
      .coin_lst_rec     (coin_lst_rec),
      .coin_lst_first   (coin_lst_first),
      .coin_lst_last    (coin_lst_last),
      .emit_idle        (emit_idle)
  );

  // ------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------

  assign topk_lst_ready = coin_live && (coin_on ? intake_open : bypass_ready);

  assign coin_trg_valid = trg_valid;
  assign coin_trg_rec = trg_rec;
  assign coin_trg_bank = trg_bank;
  assign coin_trg_veto = trg_veto;
  assign coin_cnt_flag = cnt_flag;
  assign coin_cnt_drop = cnt_drop;
  assign coin_cnt_partial = cnt_partial;

  assign coin_idle = !cmp_open && !cmp_held &&
      (coin_state == ST_IDLE) && (lists_stored == {(LIST_PTR_W + 1) {1'b0}}) && emit_idle &&
      !trg_valid;

endmodule
