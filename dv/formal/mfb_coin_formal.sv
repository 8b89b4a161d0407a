// Coincidence stage against any lists from top-K, any ring writer stall and any run, drain and
// idle sequence. COIN_ORDER checks that every list leaves once and in arrival order, COIN_JUDGE
// that no list is judged before the passes that make its rule hold, and COIN_COVER and
// COIN_STOPPED_BEAM cover the cases that show both checks are not vacuous.
module mfb_coin_formal (
    input logic clk,
    input logic rst_n,
    input logic [1:0] coin_mode,
    input logic coin_veto,
    input logic [15:0] coin_time,
    input logic [9:0] coin_trial,
    input logic [3:0] coin_beams,
    input logic [3:0] active_beams,
    input logic enable_rise,
    input logic drain_start,
    input logic idle_rise,
    input logic topk_lst_valid,
    input logic [63:0] in_index,
    input logic [2:0] in_beam,
    input logic [3:0] in_flags,
    input logic [7:0] in_count,
    input logic [31:0] in_time,
    input logic [9:0] in_trial_lo,
    input logic [9:0] in_trial_hi,
    input logic coin_lst_ready,
    input logic watch_pick
);

`include "mfb_defs.vh"

  localparam int SEQ_W = 8;
  localparam int ID_W = MFB_INDEX_W + MFB_BEAM_W + 4;

  // ------------------------------------------------------------------
  // Stage under test
  // ------------------------------------------------------------------

  logic regs_idle;
  logic regs_coin_drain;
  logic topk_lst_ready;
  logic topk_lst_first;
  logic topk_lst_last;
  logic [MFB_REC_W-1:0] topk_lst_rec;
  logic coin_lst_valid;
  logic [MFB_REC_W-1:0] coin_lst_rec;
  logic coin_lst_first;
  logic coin_lst_last;
  logic coin_trg_valid;
  logic coin_trg_veto;
  logic coin_idle;

  mfb_coin dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_coin_mode   (coin_mode),
      .regs_coin_veto   (coin_veto),
      .regs_coin_time   (coin_time),
      .regs_coin_trial  (coin_trial),
      .regs_coin_beams  (coin_beams),
      .regs_active_beams(active_beams),
      .regs_idle        (regs_idle),
      .regs_coin_drain  (regs_coin_drain),
      .topk_lst_valid   (topk_lst_valid),
      .topk_lst_ready   (topk_lst_ready),
      .topk_lst_rec     (topk_lst_rec),
      .topk_lst_first   (topk_lst_first),
      .topk_lst_last    (topk_lst_last),
      .coin_lst_valid   (coin_lst_valid),
      .coin_lst_ready   (coin_lst_ready),
      .coin_lst_rec     (coin_lst_rec),
      .coin_lst_first   (coin_lst_first),
      .coin_lst_last    (coin_lst_last),
      .coin_trg_valid   (coin_trg_valid),
      .coin_trg_rec     (),
      .coin_trg_bank    (),
      .coin_trg_veto    (coin_trg_veto),
      .coin_cnt_flag    (),
      .coin_cnt_drop    (),
      .coin_cnt_partial (),
      .coin_idle        (coin_idle)
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  wire checking = rst_n && !init;

  // ------------------------------------------------------------------
  // Registers: fixed for the whole run, within the specification's ranges
  // ------------------------------------------------------------------

  // The order proof runs the mode off apart from the two modes that judge, because the mode-off
  // pass-through lets far more lists through in the same number of clocks
  always_comb begin
`ifdef COIN_MODE_OFF
    assume (coin_mode == MFB_COIN_MODE_OFF);
`elsif COIN_MODE_ON
    assume (coin_mode == MFB_COIN_MODE_FLAG || coin_mode == MFB_COIN_MODE_DROP);
`else
    assume (coin_mode != 2'd3);
`endif
    assume (active_beams >= 4'd1 && active_beams <= 4'(MFB_BEAMS));
    assume (coin_beams >= 4'd1 && coin_beams <= 4'(MFB_BEAMS - 1));
  end

  always_ff @(posedge clk) begin
    if (!init) begin
      assume ({coin_mode, coin_veto, coin_time, coin_trial, coin_beams, active_beams} ==
              $past({coin_mode, coin_veto, coin_time, coin_trial, coin_beams, active_beams}));
    end
  end

  // ------------------------------------------------------------------
  // Run, drain and idle as the register file sequences them
  // ------------------------------------------------------------------

  // Lists arrive only while running, and the drain starts between lists once top-K is empty.
  // Idle rises once the stage is empty and stays until the next enable.
  logic [7:0] records_left;
  logic held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_idle <= 1'b1;
      regs_coin_drain <= 1'b0;
    end else if (regs_idle) begin
      if (enable_rise) begin
        regs_idle <= 1'b0;
        regs_coin_drain <= 1'b0;
      end
    end else if (!regs_coin_drain) begin
      if (drain_start && records_left == 8'd0 && !topk_lst_valid) regs_coin_drain <= 1'b1;
    end else if (idle_rise && coin_idle) begin
      regs_idle <= 1'b1;
    end
  end

  always_comb begin
    if (regs_idle || regs_coin_drain) assume (!topk_lst_valid);
  end

  // ------------------------------------------------------------------
  // Lists from top-K: a header whose count gives the records that follow, beats held until taken
  // ------------------------------------------------------------------

  wire in_take = topk_lst_valid && topk_lst_ready;

  assign topk_lst_first = (records_left == 8'd0);
  assign topk_lst_last = topk_lst_first ? (in_count == 8'd0) : (records_left == 8'd1);

  always_comb begin
    topk_lst_rec = '0;
    if (topk_lst_first) begin
      topk_lst_rec[MFB_LH_INDEX_LSB+:MFB_INDEX_W] = in_index;
      topk_lst_rec[MFB_LH_COUNT_LSB+:8] = in_count;
      topk_lst_rec[MFB_LH_BEAM_LSB+:MFB_BEAM_W] = in_beam;
      topk_lst_rec[MFB_LH_GAP_BIT+:4] = in_flags;
    end else begin
      topk_lst_rec[MFB_CR_TOA_INT_LSB+:32] = in_time;
      topk_lst_rec[MFB_CR_TRIAL_LO_LSB+:MFB_TRIAL_W] = in_trial_lo;
      topk_lst_rec[MFB_CR_TRIAL_HI_LSB+:MFB_TRIAL_W] = in_trial_hi;
    end
  end

`ifdef COIN_NARROW
  // Set indices on 64 values, three bits in each half, so that the split compares still see
  // carries and borrows between the halves
  always_comb begin
    assume ((in_index & ~64'h0000_0003_8000_0700) == '0);
  end
`endif

  always_comb begin
    if (topk_lst_first) begin
      assume (in_count <= 8'(MFB_TOPK));
      assume ({1'b0, in_beam} < active_beams);
    end else begin
      assume (in_trial_lo <= in_trial_hi);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) records_left <= 8'd0;
    else if (in_take) records_left <= topk_lst_first ? in_count : records_left - 8'd1;
  end

  logic [MFB_REC_W-1:0] held_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_valid <= 1'b0;
    else held_valid <= topk_lst_valid && !topk_lst_ready;
  end

  always_ff @(posedge clk) held_rec <= topk_lst_rec;

  always_comb begin
    if (held_valid) assume (topk_lst_valid && topk_lst_rec == held_rec);
  end

  // ------------------------------------------------------------------
  // Lists out, counted and framed
  // ------------------------------------------------------------------

  function automatic logic [ID_W-1:0] list_id(input logic [MFB_REC_W-1:0] header);
    return {
      header[MFB_LH_CBANK_BIT:MFB_LH_GAP_BIT],
      header[MFB_LH_BEAM_LSB+:MFB_BEAM_W],
      header[MFB_LH_INDEX_LSB+:MFB_INDEX_W]
    };
  endfunction

  wire in_header = in_take && topk_lst_first;
  wire out_take = coin_lst_valid && coin_lst_ready;
  wire out_header = out_take && coin_lst_first;
  wire [7:0] out_count = coin_lst_rec[MFB_LH_COUNT_LSB+:8];

  logic [SEQ_W-1:0] lists_in;
  logic [SEQ_W-1:0] lists_out;
  logic out_inside;
  logic [7:0] out_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lists_in <= '0;
      lists_out <= '0;
      out_inside <= 1'b0;
      out_left <= 8'd0;
    end else begin
      lists_in  <= lists_in + SEQ_W'(in_header);
      lists_out <= lists_out + SEQ_W'(out_header);
      if (out_take) begin
        out_inside <= !coin_lst_last;
        out_left <= coin_lst_first ? out_count : out_left - 8'd1;
      end
    end
  end

  wire [SEQ_W-1:0] lists_held = lists_in - lists_out;

  // One arriving list, picked freely, is watched through the stage
  logic watch_armed;
  logic [SEQ_W-1:0] watch_seq;
  logic [ID_W-1:0] watch_id;
  logic [7:0] watch_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
    end else if (in_header && watch_pick && !watch_armed) begin
      watch_armed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_header && watch_pick && !watch_armed) begin
      watch_seq <= lists_in;
      watch_id <= list_id(topk_lst_rec);
      watch_count <= in_count;
    end
  end

  wire watch_out = out_header && watch_armed && lists_out == watch_seq;
  wire watch_matches = list_id(coin_lst_rec) == watch_id &&
      (coin_mode == MFB_COIN_MODE_DROP ? out_count <= watch_count : out_count == watch_count);

  // ------------------------------------------------------------------
  // Judgement events and the latest index of every beam as the passes leave them
  // ------------------------------------------------------------------

  wire pass_end = dut.coin_pass_end;
  wire judge_end = dut.coin_judge_end;
  wire [MFB_INDEX_W-1:0] judge_index = dut.judge_index;
  wire [MFB_BEAM_W-1:0] judge_beam = dut.judge_beam;
  wire judge_partial = dut.judge_partial;

  logic [MFB_INDEX_W-1:0] latest[MFB_BEAMS];
  logic [MFB_BEAMS-1:0] latest_valid;
  logic [SEQ_W-1:0] passes;
  logic [SEQ_W-1:0] judgements;
  logic rule;

  always_comb begin
    rule = 1'b1;
    for (int beam = 0; beam < MFB_BEAMS; beam++) begin
      if (beam < int'(active_beams) && beam != int'(judge_beam) &&
          !(latest_valid[beam] && latest[beam] >= judge_index)) begin
        rule = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_valid <= '0;
      passes <= '0;
      judgements <= '0;
    end else begin
      passes <= passes + SEQ_W'(pass_end);
      judgements <= judgements + SEQ_W'(judge_end);
      if (dut.latest_clear) latest_valid <= '0;
      for (int beam = 0; beam < MFB_BEAMS; beam++) begin
        if (pass_end && int'(dut.cmp_beam) == beam) latest_valid[beam] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < MFB_BEAMS; beam++) begin
      if (pass_end && int'(dut.cmp_beam) == beam) latest[beam] <= dut.cmp_index;
    end
  end

  // The watched list is also judged in its arrival place
  wire watch_judged = judge_end && watch_armed && judgements == watch_seq;
  wire watch_judge_matches = {judge_beam, judge_index} == watch_id[MFB_BEAM_W+MFB_INDEX_W-1:0];

  // A pass has ended only when its key reads, compares and write-backs have all finished
  wire pass_quiet = !dut.key_read && !dut.key_read_q && !dut.pass_busy && !dut.pass_hit_valid &&
      !dut.pass_wb_valid && !dut.append_we;

`ifdef COIN_STOPPED_BEAM
  // Beam 1 never delivers and the ring writer takes nothing, so beam 0's lists fill the record
  // store and a later arrival must force the oldest one out
  always_comb begin
    assume (coin_mode == MFB_COIN_MODE_FLAG && active_beams == 4'd2 && !coin_lst_ready);
    assume (enable_rise && !drain_start);
    assume (topk_lst_valid == !regs_idle);
    if (topk_lst_first) begin
      assume (in_beam == 3'd0 && in_count == 8'd1 && in_flags == 4'd0);
      assume (in_index == {{(MFB_INDEX_W - SEQ_W - 8) {1'b0}}, lists_in, 8'd0});
    end else begin
      assume (in_time == '0 && in_trial_lo == '0 && in_trial_hi == '0);
    end
  end

  always @(posedge clk) begin
    if (checking) cover (judge_end && judge_partial);
  end
`endif

`ifdef COIN_PASS_CUT
  // The proof jobs cut the compare pipeline's outputs loose, so any compare result, expiry and
  // write-back can come back. Only its timing is kept: five stages from the key read.
  logic [4:0] pass_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_stage <= '0;
    else pass_stage <= {pass_stage[3:0], dut.key_read_q};
  end

  always_comb begin
    assume (dut.pass_busy == (pass_stage[3:0] != '0));
    assume (dut.pass_hit_valid == pass_stage[4]);
    assume (!dut.pass_wb_valid || dut.pass_hit_valid);
  end
`endif

  // ------------------------------------------------------------------
  // Properties
  // ------------------------------------------------------------------

`ifdef COIN_ORDER
  always @(posedge clk) begin
    if (checking) begin
      assert (!out_header || lists_held != '0);
      assert (!watch_out || watch_matches);
      assert (!out_take || coin_lst_first == !out_inside);
      assert (!out_take || coin_mode == MFB_COIN_MODE_OFF ||
              (coin_lst_first ? (coin_lst_last == (out_count == 8'd0)) :
               (out_left != 8'd0 && coin_lst_last == (out_left == 8'd1))));
      assert (!coin_idle || (lists_held == '0 && (coin_mode == MFB_COIN_MODE_OFF || !out_inside)));
      assert (coin_mode != MFB_COIN_MODE_OFF || !(coin_trg_valid || pass_end || judge_end));
    end
  end
`endif

`ifdef COIN_JUDGE
  always @(posedge clk) begin
    if (checking) begin
      assert (!judge_end || judge_partial == !rule);
      assert (!judge_end || SEQ_W'(passes - judgements) != '0);
      assert (!(judge_end && pass_end));
      assert (!watch_judged || watch_judge_matches);
      assert (!pass_end || pass_quiet);
    end
  end
`endif

  // ------------------------------------------------------------------
  // Cases that the checks must reach
  // ------------------------------------------------------------------

`ifdef COIN_COVER
  wire judge_by_rule = judge_end && !judge_partial && !regs_coin_drain;
  wire judge_drain = judge_end && judge_partial && regs_coin_drain;

  always @(posedge clk) begin
    if (checking) begin
      cover (judge_by_rule);
      cover (judge_drain);
      cover (out_header && coin_mode == MFB_COIN_MODE_OFF);
      cover (out_header && coin_mode == MFB_COIN_MODE_FLAG);
      cover (out_header && coin_mode == MFB_COIN_MODE_DROP);
      cover (coin_trg_valid && coin_trg_veto);
      cover (watch_out && lists_out != '0);
      cover (regs_idle && regs_coin_drain && lists_out != '0);
    end
  end
`endif

endmodule
