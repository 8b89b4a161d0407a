// Coincidence stage against its mutant m49 or m53, from a reset in the first cycle
module mfb_coin_miter (
    input logic clk,
    input logic rst_n,
    input logic [1:0] regs_coin_mode,
    input logic regs_coin_veto,
    input logic [15:0] regs_coin_time,
    input logic [9:0] regs_coin_trial,
    input logic [3:0] regs_coin_beams,
    input logic [3:0] regs_active_beams,
    input logic regs_idle,
    input logic regs_coin_drain,
    input logic topk_lst_valid,
    input logic [255:0] topk_lst_rec,
    input logic topk_lst_first,
    input logic topk_lst_last,
    input logic coin_lst_ready
);

`include "mfb_defs.vh"
`include "mfb_coin_key.vh"

  localparam int K = MFB_TOPK;
  localparam int KEYS = MFB_COIN_KEYS;
  localparam int RECS = MFB_COIN_RECS;
  localparam int LISTS = MFB_COIN_LISTS;
  localparam int REC_SLOTS = 1 << MFB_REC_PTR_W;

  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_PASS = 4'd1;
  localparam logic [3:0] ST_LATEST = 4'd5;
  localparam logic [3:0] ST_JUDGE_LOAD = 4'd6;
  localparam logic [3:0] ST_JUDGE_CMP = 4'd7;
  localparam logic [3:0] ST_JUDGE_DONE = 4'd10;
  localparam logic [3:0] ST_ROOM = 4'd11;
  localparam logic [3:0] ST_STORE = 4'd12;

  `define PORTS(p) \
    .clk(clk), .rst_n(rst_n), .regs_coin_mode(regs_coin_mode), .regs_coin_veto(regs_coin_veto), \
    .regs_coin_time(regs_coin_time), .regs_coin_trial(regs_coin_trial), .regs_coin_beams(regs_coin_beams), \
    .regs_active_beams(regs_active_beams), .regs_idle(regs_idle), .regs_coin_drain(regs_coin_drain), \
    .topk_lst_valid(topk_lst_valid), .topk_lst_ready(p``_ready), .topk_lst_rec(topk_lst_rec), \
    .topk_lst_first(topk_lst_first), .topk_lst_last(topk_lst_last), .coin_lst_valid(p``_lst_valid), \
    .coin_lst_ready(coin_lst_ready), .coin_lst_rec(p``_lst_rec), .coin_lst_first(p``_lst_first), \
    .coin_lst_last(p``_lst_last), .coin_trg_valid(p``_trg_valid), .coin_trg_rec(p``_trg_rec), \
    .coin_trg_bank(p``_trg_bank), .coin_trg_veto(p``_trg_veto), .coin_cnt_flag(p``_cnt_flag), \
    .coin_cnt_drop(p``_cnt_drop), .coin_cnt_partial(p``_cnt_partial), .coin_idle(p``_idle)

  logic g_ready, m_ready, g_lst_valid, m_lst_valid, g_lst_first, m_lst_first, g_lst_last, m_lst_last;
  logic g_trg_valid, m_trg_valid, g_trg_bank, m_trg_bank, g_trg_veto, m_trg_veto;
  logic g_cnt_partial, m_cnt_partial, g_idle, m_idle;
  logic [MFB_REC_W-1:0] g_lst_rec, m_lst_rec;
  logic [MFB_TRIG_W-1:0] g_trg_rec, m_trg_rec;
  logic [MFB_COIN_COUNT_W-1:0] g_cnt_flag, m_cnt_flag, g_cnt_drop, m_cnt_drop;

  mfb_coin gold (`PORTS(g));
  mfb_coin_mutant gate (`PORTS(m));

  // Reset in the first cycle
  logic first = 1'b1;
  logic seen_reset = 1'b0;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) seen_reset <= 1'b1;
  end

  always_comb if (first) assume (!rst_n);

  // Every output once reset has been seen
  always_comb begin
    if (seen_reset && rst_n) begin
      assert (g_ready == m_ready);
      assert (g_lst_valid == m_lst_valid && g_lst_first == m_lst_first && g_lst_last == m_lst_last);
      assert (g_lst_rec == m_lst_rec);
      assert (g_trg_valid == m_trg_valid && g_trg_bank == m_trg_bank && g_trg_veto == m_trg_veto);
      assert (g_trg_rec == m_trg_rec);
      assert (g_cnt_flag == m_cnt_flag && g_cnt_drop == m_cnt_drop && g_cnt_partial == m_cnt_partial);
      assert (g_idle == m_idle);
    end
  end

  // ------------------------------------------------------------------
  // Registers of the two copies, equal at power-up and asserted equal at every step
  // ------------------------------------------------------------------

  `define SAME(name) (gold.name == gate.name)

  logic same_coin;
  logic same_pass;
  logic same_emit;

  assign same_coin = `SAME(coin_on) && `SAME(coin_drop) && `SAME(coin_live) && `SAME(active) &&
      `SAME(coin_state) && `SAME(intake_open) && `SAME(cmp_open) && `SAME(cmp_held) &&
      `SAME(cmp_header) && `SAME(step) && `SAME(latest_valid) && `SAME(key_head) &&
      `SAME(key_count) && `SAME(key_cursor) && `SAME(key_left) && `SAME(key_read_q) &&
      `SAME(prefix_count) && `SAME(prefix_open) && `SAME(list_head) && `SAME(list_judge) &&
      `SAME(list_tail) && `SAME(lists_judged) && `SAME(lists_waiting) && `SAME(recs_waiting) &&
      `SAME(recs_used) && `SAME(rec_tail) && `SAME(new_key_base) && `SAME(key_free_limit_q) &&
      `SAME(judge_pending) && `SAME(judge_index) && `SAME(judge_beam) && `SAME(judge_count) &&
      `SAME(judge_key) && `SAME(judge_slot) && `SAME(judge_lo_reached) && `SAME(judge_hi_above) &&
      `SAME(judge_hi_equal) && `SAME(judge_partial) && `SAME(judge_flagged) &&
      `SAME(judge_fetch_q) && `SAME(judge_mask_valid) && `SAME(judge_mask) &&
      `SAME(judge_fetch_slot) && `SAME(judge_mask_slot) && `SAME(append_we) &&
      `SAME(append_addr) && `SAME(append_key) && `SAME(store_addr) && `SAME(store_rec) &&
      `SAME(mask_we) && `SAME(mask_addr) && `SAME(mask_data) && `SAME(trg_valid) &&
      `SAME(trg_rec) && `SAME(trg_bank) && `SAME(trg_veto) && `SAME(cnt_flag) &&
      `SAME(cnt_drop) && `SAME(cnt_partial) && `SAME(key_read_addr_q);

  assign same_pass = `SAME(u_pass.time_high) && `SAME(u_pass.time_low) && `SAME(u_pass.trial_span) &&
      `SAME(u_pass.rec_hi_wide) && `SAME(u_pass.index_hi_up) && `SAME(u_pass.index_hi_down) &&
      `SAME(u_pass.valid_s1) && `SAME(u_pass.valid_s2) && `SAME(u_pass.valid_s3) &&
      `SAME(u_pass.valid_s4) && `SAME(u_pass.key_s1) && `SAME(u_pass.addr_s1) &&
      `SAME(u_pass.key_s2) && `SAME(u_pass.addr_s2) && `SAME(u_pass.ahead_lo_s2) &&
      `SAME(u_pass.behind_lo_s2) && `SAME(u_pass.bound_lo_s2) && `SAME(u_pass.hi_same_s2) &&
      `SAME(u_pass.hi_above_s2) && `SAME(u_pass.hi_below_s2) && `SAME(u_pass.time_diff_s2) &&
      `SAME(u_pass.key_hi_wide_s2) && `SAME(u_pass.key_s3) && `SAME(u_pass.addr_s3) &&
      `SAME(u_pass.ahead_lo_s3) && `SAME(u_pass.behind_lo_s3) && `SAME(u_pass.ahead_near_s3) &&
      `SAME(u_pass.behind_near_s3) && `SAME(u_pass.bound_hi_s3) && `SAME(u_pass.later_lo_s3) &&
      `SAME(u_pass.near_s3) && `SAME(u_pass.key_s4) && `SAME(u_pass.addr_s4) &&
      `SAME(u_pass.window_s4) && `SAME(u_pass.later_lo_s4) && `SAME(u_pass.later_hi_s4) &&
      `SAME(u_pass.equal_hi_s4) && `SAME(u_pass.near_s4) && `SAME(u_pass.pass_hit_valid) &&
      `SAME(u_pass.pass_wb_valid) && `SAME(u_pass.pass_hit_beam) && `SAME(u_pass.pass_expired) &&
      `SAME(u_pass.pass_wb_addr);

  assign same_emit = `SAME(u_emit.reading) && `SAME(u_emit.read_left) && `SAME(u_emit.list_kept) &&
      `SAME(u_emit.list_flagged) && `SAME(u_emit.list_partial) && `SAME(u_emit.list_drop) &&
      `SAME(u_emit.emit_rd_addr) && `SAME(u_emit.header_next) && `SAME(u_emit.fetch_valid) &&
      `SAME(u_emit.fetch_header) && `SAME(u_emit.queue_wr) && `SAME(u_emit.queue_rd) &&
      `SAME(u_emit.queue_count) && `SAME(u_emit.sent_count) && `SAME(u_emit.queue_entry[0]) &&
      `SAME(u_emit.queue_entry[1]);

  // Arrays and the key and mask stores, whole
  logic [K-1:0] same_cmp;
  logic [MFB_BEAMS-1:0] same_latest;
  logic [LISTS-1:0] same_list;
  logic [KEYS-1:0] same_key;
  logic [REC_SLOTS-1:0] same_mask;

  for (genvar rec = 0; rec < K; rec++) begin : g_cmp
    assign same_cmp[rec] = `SAME(cmp_rec[rec]) && `SAME(cmp_mask[rec]);
  end

  for (genvar beam = 0; beam < MFB_BEAMS; beam++) begin : g_latest
    assign same_latest[beam] = `SAME(latest[beam]);
  end

  for (genvar list = 0; list < LISTS; list++) begin : g_list
    assign same_list[list] = `SAME(list_rec_base[list]) && `SAME(list_count[list]) &&
        `SAME(list_key_base[list]) && `SAME(list_index[list]) && `SAME(list_beam[list]) &&
        `SAME(list_flagged[list]) && `SAME(list_partial[list]);
  end

  for (genvar key = 0; key < KEYS; key++) begin : g_key
    assign same_key[key] = `SAME(u_key_store.g_flops.mem[key]);
  end

  for (genvar slot = 0; slot < REC_SLOTS; slot++) begin : g_mask
    assign same_mask[slot] = `SAME(u_mask_store.g_flops.mem[slot]);
  end

  wire same_ram_reads = `SAME(u_key_store.g_flops.rdata_q) && `SAME(u_mask_store.g_flops.rdata_q);

  // Record store words and read registers, from flops or one macro column at a time
  logic [REC_SLOTS-1:0] same_record;
  logic [REC_SLOTS-1:0] store_rec_held;
  logic same_record_read;

  if (MFB_REC_W * REC_SLOTS <= 4096) begin : g_record_flops
    `define RECORDS(copy) copy.u_record_store.g_flops

    for (genvar slot = 0; slot < REC_SLOTS; slot++) begin : g_slot
      assign same_record[slot] = `RECORDS(gold).mem[slot] == `RECORDS(gate).mem[slot];
      assign store_rec_held[slot] = `RECORDS(gold).mem[slot] == gold.store_rec;
    end

    assign same_record_read = `RECORDS(gold).rdata_q == `RECORDS(gate).rdata_q;
  end else begin : g_record_macros
    localparam int COLS = 6;
    localparam int COL_W = 46;
    logic [COLS-1:0][REC_SLOTS-1:0] same_column;
    logic [COLS-1:0][REC_SLOTS-1:0] held_column;
    logic [COLS-1:0] same_read;
    wire [COLS*COL_W-1:0] store_tile = {{(COLS * COL_W - MFB_REC_W) {1'b0}}, gold.store_rec};

    `define COLUMN(copy, col) copy.u_record_store.g_macro.g_row[0].g_col[col].g_32x46.u_macro

    for (genvar col = 0; col < COLS; col++) begin : g_col
      for (genvar slot = 0; slot < REC_SLOTS; slot++) begin : g_slot
        assign same_column[col][slot] = `COLUMN(gold, col).mem[slot] == `COLUMN(gate, col).mem[slot];
        assign held_column[col][slot] = `COLUMN(gold, col).mem[slot] == store_tile[col*COL_W+:COL_W];
      end
      assign same_read[col] = `COLUMN(gold, col).rdata_out == `COLUMN(gate, col).rdata_out;
    end

    for (genvar slot = 0; slot < REC_SLOTS; slot++) begin : g_slot
      assign same_record[slot] = &{same_column[0][slot], same_column[1][slot], same_column[2][slot],
                                   same_column[3][slot], same_column[4][slot], same_column[5][slot]};
      assign store_rec_held[slot] = &{held_column[0][slot], held_column[1][slot], held_column[2][slot],
                                      held_column[3][slot], held_column[4][slot], held_column[5][slot]};
    end

    assign same_record_read = &same_read;
  end

  // Both copies power up alike, so the proof covers every power-up state of the stage. m49's
  // count is left free in the mutant, since its reset no longer sets it.
  always_comb begin
    if (first) begin
      assume (same_coin && same_pass && same_emit && same_ram_reads && same_record_read);
      assume (&same_cmp && &same_latest && &same_list && &same_key && &same_mask && &same_record);
      assume (`SAME(u_pass.pass_hit) && `SAME(u_pass.pass_wb_key));
`ifdef M53
      assume (`SAME(cmp_count));
`endif
    end
  end

  always_comb begin
    assert (same_coin && same_pass && same_emit && same_ram_reads);
    assert (&same_cmp && &same_latest && &same_list && &same_key && &same_mask);
  end

  // The compare registers hold still from the list's last beat until it has entered the store
  always_comb begin
    if (gold.cmp_held) assert (!gold.intake_open);
    if (gold.judge_pending) assert (gold.cmp_held);
    if (gold.coin_state >= ST_PASS && gold.coin_state <= ST_LATEST) assert (gold.cmp_held);
    if (gold.coin_state == ST_ROOM || gold.coin_state == ST_STORE) assert (gold.judge_pending);
  end

`ifdef COVER
  // Lists taken with the coincidence on meet in a pass and leave judged, so the rules leave room
  // for traffic
  always_comb begin
    cover (gold.u_pass.pass_hit_valid && gold.u_pass.pass_hit != 0);
    cover (gold.coin_judge_end && !gold.judge_partial && gold.judge_count != 0);
    cover (gold.emit_done && gold.list_count[gold.list_head] != 0);
  end
`endif

`ifdef M49

  // ------------------------------------------------------------------
  // m49: the record count differs until a header has been taken
  // ------------------------------------------------------------------

  // The bank's rules for the stage's inputs, each asserted by the stage's bound checker: a list
  // starts with its header, the mode changes only while idle or in reset, and while idle no
  // list is offered or half taken.
  logic list_open = 1'b0;
  logic [1:0] mode_before;
  logic header_seen = 1'b0;

  always_ff @(posedge clk) mode_before <= regs_coin_mode;

  // The shadow state is reset like the stage, so that it clears as soon as reset is asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_open <= 1'b0;
      header_seen <= 1'b0;
    end else begin
      if (topk_lst_valid && g_ready) list_open <= !topk_lst_last;
      if (gold.intake_first) header_seen <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !first) begin
      if (topk_lst_valid && g_ready) assume (topk_lst_first == !list_open);
      if (regs_coin_mode != mode_before) assume (regs_idle);
      if (regs_idle) assume (!topk_lst_valid && !list_open);
    end
  end

  // Before the first header nothing reads the count
  always_comb begin
    assert (same_record_read && &same_record && `SAME(store_we));
    assert (gold.coin_live || !gold.intake_open);
    if (header_seen) assert (`SAME(cmp_count));
    if (gold.u_pass.pass_hit_valid) assert (`SAME(u_pass.pass_hit));
    if (gold.u_pass.pass_wb_valid) assert (`SAME(u_pass.pass_wb_key));
    if (!header_seen) begin
      assert (gold.coin_state == ST_IDLE && !gold.cmp_open && !gold.cmp_held);
      assert (gold.lists_waiting == 0 && !gold.judge_pending && !gold.key_read_q);
      assert (!gold.u_pass.valid_s1 && !gold.u_pass.valid_s2 && !gold.u_pass.valid_s3);
      assert (!gold.u_pass.valid_s4 && !gold.u_pass.pass_hit_valid && !gold.u_pass.pass_wb_valid);
    end
    if (list_open && rst_n) assert (gold.coin_on == (regs_coin_mode != MFB_COIN_MODE_OFF));
    if (list_open && gold.coin_on) assert (gold.cmp_open);
  end

`endif

`ifdef M53

  // ------------------------------------------------------------------
  // m53: record-store words differ only in slots not written since reset
  // ------------------------------------------------------------------

  logic [REC_SLOTS-1:0] written = '0;
  logic read_stale = 1'b0;

  // Slots written since reset, cleared as soon as reset is asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (gold.store_we) begin
      written[gold.store_addr] <= 1'b1;
    end
  end

  // The read register may differ after a read of a slot not written since reset
  always_ff @(posedge clk) begin
    if (gold.emit_rd_en) read_stale <= !written[gold.emit_rd_addr];
  end

  // Written, or written at the end of this clock
  logic [REC_SLOTS-1:0] landing;

  always_comb begin
    landing = written;
    if (gold.store_we) landing[gold.store_addr] = 1'b1;
  end

  function automatic int slot_at(input int base, input int offset);
    return (base + offset >= RECS) ? base + offset - RECS : base + offset;
  endfunction

  // The extra writes put back the word that the slot written last already holds
  always_comb begin
    assert (`SAME(cmp_count) && `SAME(u_pass.pass_hit) && `SAME(u_pass.pass_wb_key));
    assert (!gold.store_we || gate.store_we);
    for (int slot = 0; slot < REC_SLOTS; slot++) begin
      if (written[slot]) assert (same_record[slot]);
      if (written[slot] && !gold.store_we && gold.store_addr == slot) assert (store_rec_held[slot]);
    end
    if (!read_stale) assert (same_record_read);
    if (gold.u_emit.fetch_valid) assert (!read_stale);
  end

  // Every slot that the emitter can still read was written since reset
  always_comb begin
    logic [MFB_LIST_PTR_W-1:0] position;

    assert (gold.rec_tail < RECS && gold.cmp_count <= K);
    assert (gold.lists_judged + gold.lists_waiting <= LISTS);
    assert (gold.list_tail == MFB_LIST_PTR_W'(gold.list_head + gold.lists_judged + gold.lists_waiting));
    assert (gold.list_judge == MFB_LIST_PTR_W'(gold.list_head + gold.lists_judged));
    if (gold.store_we) assert (gold.coin_state == ST_STORE || gold.coin_state == ST_JUDGE_LOAD);
    if (gold.coin_state >= ST_JUDGE_CMP && gold.coin_state <= ST_JUDGE_DONE) assert (gold.lists_waiting != 0);

    for (int list = 0; list < LISTS; list++) begin
      position = MFB_LIST_PTR_W'(list) - gold.list_head;
      if ({1'b0, position} < gold.lists_judged + gold.lists_waiting) begin
        assert (gold.list_rec_base[list] < RECS && gold.list_count[list] <= K);
        for (int offset = 0; offset <= K; offset++) begin
          if (offset <= gold.list_count[list]) begin
            if ({1'b0, position} < gold.lists_judged)
              assert (written[slot_at(gold.list_rec_base[list], offset)]);
            else assert (landing[slot_at(gold.list_rec_base[list], offset)]);
          end
        end
      end
    end

    if (gold.coin_state == ST_STORE) begin
      assert (gold.lists_judged + gold.lists_waiting < LISTS);
      assert (gold.list_rec_base[gold.list_tail] < RECS && gold.step <= gold.cmp_count);
      assert (gold.list_count[gold.list_tail] == gold.cmp_count);
      assert (gold.rec_tail == slot_at(gold.list_rec_base[gold.list_tail], gold.step));
      for (int offset = 0; offset < K + 1; offset++) begin
        if (offset < gold.step) assert (landing[slot_at(gold.list_rec_base[gold.list_tail], offset)]);
      end
    end

    if (gold.u_emit.reading) begin
      assert (gold.lists_judged != 0);
      assert (gold.u_emit.emit_rd_addr < RECS && gold.u_emit.read_left <= K);
      for (int offset = 0; offset <= K; offset++) begin
        if (offset <= gold.u_emit.read_left) assert (written[slot_at(gold.u_emit.emit_rd_addr, offset)]);
      end
    end
  end

`endif

endmodule
