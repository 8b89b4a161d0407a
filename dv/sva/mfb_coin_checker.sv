// Coincidence stage checks: list handshakes and framing, every list out once and in order, and
// judgement only after the compare passes that make the rule hold
module mfb_coin_checker (
    clk,
    rst_n,
    regs_coin_mode,
    regs_active_beams,
    regs_idle,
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
    coin_idle,
    pass_end,
    pass_index,
    pass_beam,
    judge_end,
    judge_index,
    judge_beam,
    judge_partial,
    latest_clear,
    pass_quiet,
    coin_trg_valid
);

`include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [1:0] regs_coin_mode;
  input logic [3:0] regs_active_beams;
  input logic regs_idle;
  input logic topk_lst_valid;
  input logic topk_lst_ready;
  input logic [MFB_REC_W-1:0] topk_lst_rec;
  input logic topk_lst_first;
  input logic topk_lst_last;
  input logic coin_lst_valid;
  input logic coin_lst_ready;
  input logic [MFB_REC_W-1:0] coin_lst_rec;
  input logic coin_lst_first;
  input logic coin_lst_last;
  input logic coin_idle;
  input logic pass_end;
  input logic [MFB_INDEX_W-1:0] pass_index;
  input logic [MFB_BEAM_W-1:0] pass_beam;
  input logic judge_end;
  input logic [MFB_INDEX_W-1:0] judge_index;
  input logic [MFB_BEAM_W-1:0] judge_beam;
  input logic judge_partial;
  input logic latest_clear;
  input logic pass_quiet;
  input logic coin_trg_valid;

  localparam int SEQ_W = 8;
  localparam int ORDER_DEPTH = 64;
  localparam int ORDER_PTR_W = 6;
  // Index, beam and the gap, break, flush and bank bits identify a list
  localparam int ID_W = MFB_INDEX_W + MFB_BEAM_W + 4;

  // Inputs may toggle at random before the first reset. A proof starts in reset, and reads
  // only the single-expression forms, so it leaves out the concurrent ones.
  logic reset_seen;
`ifdef FORMAL
  assign reset_seen = 1'b1;
`else
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;
`endif

  logic checking;
  assign checking = rst_n && reset_seen;

`ifndef FORMAL
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!checking);
`endif

  function automatic logic [ID_W-1:0] list_id(input logic [MFB_REC_W-1:0] header);
    return {
      header[MFB_LH_CBANK_BIT:MFB_LH_GAP_BIT],
      header[MFB_LH_BEAM_LSB+:MFB_BEAM_W],
      header[MFB_LH_INDEX_LSB+:MFB_INDEX_W]
    };
  endfunction

  // ------------------------------------------------------------------
  // Previous-clock copies for the single-expression forms
  // ------------------------------------------------------------------

  logic in_stall_q;
  logic [MFB_REC_W+1:0] in_beat_q;
  logic out_stall_q;
  logic [MFB_REC_W+1:0] out_beat_q;
  logic [1:0] mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_stall_q  <= 1'b0;
      out_stall_q <= 1'b0;
    end else begin
      in_stall_q  <= topk_lst_valid && !topk_lst_ready;
      out_stall_q <= coin_lst_valid && !coin_lst_ready;
    end
  end

  always_ff @(posedge clk) begin
    in_beat_q  <= {topk_lst_first, topk_lst_last, topk_lst_rec};
    out_beat_q <= {coin_lst_first, coin_lst_last, coin_lst_rec};
    mode_q     <= regs_coin_mode;
  end

  // ------------------------------------------------------------------
  // Handshakes
  // ------------------------------------------------------------------

`ifndef FORMAL
  a_in_stable :
  assert property (topk_lst_valid && !topk_lst_ready |=>
                   topk_lst_valid && $stable(topk_lst_rec) && $stable(topk_lst_first) &&
                   $stable(topk_lst_last))
  else $error("arriving list beat changed before it was taken");
`endif

`ifndef FORMAL
  a_out_stable :
  assert property (coin_lst_valid && !coin_lst_ready |=>
                   coin_lst_valid && $stable(coin_lst_rec) && $stable(coin_lst_first) &&
                   $stable(coin_lst_last))
  else $error("list beat to the ring writer changed before it was taken");
`endif

  always @(posedge clk) begin
    if (checking) begin
      f_in_stable :
      assert (!in_stall_q || (topk_lst_valid && {topk_lst_first, topk_lst_last, topk_lst_rec} == in_beat_q));
      f_out_stable :
      assert (!out_stall_q || (coin_lst_valid && {coin_lst_first, coin_lst_last, coin_lst_rec} == out_beat_q));
    end
  end

  // ------------------------------------------------------------------
  // Framing: a list is a header beat with first, then its records, the last with last
  // ------------------------------------------------------------------

  logic in_inside;
  logic out_inside;
  logic [7:0] out_left;

  wire in_take = topk_lst_valid && topk_lst_ready;
  wire out_take = coin_lst_valid && coin_lst_ready;
  wire [7:0] out_count = coin_lst_rec[MFB_LH_COUNT_LSB+:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_inside <= 1'b0;
      out_inside <= 1'b0;
      out_left <= 8'd0;
    end else begin
      if (in_take) begin
        in_inside <= !topk_lst_last;
      end
      if (out_take) begin
        out_inside <= !coin_lst_last;
        out_left <= coin_lst_first ? out_count : out_left - 8'd1;
      end
    end
  end

`ifndef FORMAL
  a_in_framing :
  assert property (in_take |-> topk_lst_first == !in_inside)
  else $error("arriving list beat with first=%0b inside=%0b", topk_lst_first, in_inside);
`endif

`ifndef FORMAL
  a_out_framing :
  assert property (out_take |-> coin_lst_first == !out_inside)
  else $error("list beat out with first=%0b inside=%0b", coin_lst_first, out_inside);
`endif

  // The registers change only while idle, and idle means that no list is offered or half taken.
  // The equivalence proof of mutant m49 assumes both rules.
`ifndef FORMAL
  a_mode_at_idle :
  assert property (regs_coin_mode != $past(regs_coin_mode) |-> regs_idle)
  else $error("coincidence mode changed from %0d to %0d while not idle", $past(regs_coin_mode), regs_coin_mode);
`endif

`ifndef FORMAL
  a_idle_no_list :
  assert property (regs_idle |-> !topk_lst_valid && !in_inside)
  else $error("list beat offered or half taken while idle");
`endif

  always @(posedge clk) begin
    if (checking) begin
      f_mode_at_idle :
      assert (regs_coin_mode == mode_q || regs_idle);
      f_idle_no_list :
      assert (!regs_idle || (!topk_lst_valid && !in_inside));
    end
  end

  // With the coincidence on, the header's count gives the records that follow it
`ifndef FORMAL
  a_out_count :
  assert property (out_take && regs_coin_mode != 2'd0 |->
                   (coin_lst_first ? (coin_lst_last == (out_count == 8'd0)) :
                    (out_left != 8'd0 && coin_lst_last == (out_left == 8'd1))))
  else $error("list out does not end after the records its header counts");
`endif

  always @(posedge clk) begin
    if (checking) begin
      f_in_framing :
      assert (!in_take || topk_lst_first == !in_inside);
      f_out_framing :
      assert (!out_take || coin_lst_first == !out_inside);
      f_out_count :
      assert (!out_take || regs_coin_mode == 2'd0 ||
              (coin_lst_first ? (coin_lst_last == (out_count == 8'd0)) :
               (out_left != 8'd0 && coin_lst_last == (out_left == 8'd1))));
    end
  end

  // ------------------------------------------------------------------
  // Every list leaves once, in arrival order, and no list leaves that did not arrive
  // ------------------------------------------------------------------

  logic [SEQ_W-1:0] lists_in;
  logic [SEQ_W-1:0] lists_out;
  logic [ID_W-1:0] order_id[ORDER_DEPTH];
  logic [7:0] order_count[ORDER_DEPTH];

  wire [ORDER_PTR_W-1:0] order_head = lists_out[ORDER_PTR_W-1:0];
  wire [SEQ_W-1:0] lists_held = lists_in - lists_out;
  wire in_header = in_take && topk_lst_first;
  wire out_header = out_take && coin_lst_first;
  wire out_matches = order_id[order_head] == list_id(coin_lst_rec) &&
      (regs_coin_mode == 2'd2 ? out_count <= order_count[order_head] :
       out_count == order_count[order_head]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lists_in  <= '0;
      lists_out <= '0;
    end else begin
      lists_in  <= lists_in + SEQ_W'(in_header);
      lists_out <= lists_out + SEQ_W'(out_header);
    end
  end

  always_ff @(posedge clk) begin
    if (in_header) begin
      order_id[lists_in[ORDER_PTR_W-1:0]] <= list_id(topk_lst_rec);
      order_count[lists_in[ORDER_PTR_W-1:0]] <= topk_lst_rec[MFB_LH_COUNT_LSB+:8];
    end
  end

`ifndef FORMAL
  a_out_after_in :
  assert property (out_header |-> lists_held != '0)
  else $error("a list left that never arrived");
`endif

`ifndef FORMAL
  a_out_in_order :
  assert property (out_header |-> out_matches)
  else $error("list %0d out of order or changed (index 0x%h beam %0d)", lists_out,
              coin_lst_rec[MFB_LH_INDEX_LSB+:MFB_INDEX_W], coin_lst_rec[MFB_LH_BEAM_LSB+:MFB_BEAM_W]);
`endif

`ifndef FORMAL
  a_held_bound :
  assert property (lists_held < SEQ_W'(ORDER_DEPTH))
  else $error("%0d lists held inside the coincidence stage", lists_held);
`endif

  // With the mode off a list may pause between beats on either side while the stage is idle
  wire idle_ok = lists_held == '0 && (regs_coin_mode == 2'd0 || (!in_inside && !out_inside));

`ifndef FORMAL
  a_idle_empty :
  assert property (coin_idle |-> idle_ok)
  else $error("idle with %0d lists inside", lists_held);
`endif

  always @(posedge clk) begin
    if (checking) begin
      f_out_after_in :
      assert (!out_header || lists_held != '0);
      f_out_in_order :
      assert (!out_header || out_matches);
      f_held_bound :
      assert (lists_held < SEQ_W'(ORDER_DEPTH));
      f_idle_empty :
      assert (!coin_idle || idle_ok);
    end
  end

  // ------------------------------------------------------------------
  // Judgement: latest indices as the pass ends leave them, and the rule at every judgement
  // ------------------------------------------------------------------

  logic [MFB_INDEX_W-1:0] latest[MFB_BEAMS];
  logic [MFB_BEAMS-1:0] latest_valid;
  logic [SEQ_W-1:0] passes;
  logic [SEQ_W-1:0] judgements;
  logic rule;

  always_comb begin
    rule = 1'b1;
    for (int beam = 0; beam < MFB_BEAMS; beam++) begin
      if (beam < int'(regs_active_beams) && beam != int'(judge_beam) &&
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
      if (latest_clear) begin
        latest_valid <= '0;
      end
      for (int beam = 0; beam < MFB_BEAMS; beam++) begin
        if (pass_end && int'(pass_beam) == beam) begin
          latest_valid[beam] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < MFB_BEAMS; beam++) begin
      if (pass_end && int'(pass_beam) == beam) begin
        latest[beam] <= pass_index;
      end
    end
  end

  // A list is judged in full only once the other beams' passes have reached its set index,
  // and marked partial only when they have not
`ifndef FORMAL
  a_judge_rule :
  assert property (judge_end |-> judge_partial == !rule)
  else $error("list (beam %0d, index 0x%h) judged with partial=%0b against its rule",
              judge_beam, judge_index, judge_partial);
`endif

  // A list is judged only after its own pass has ended
`ifndef FORMAL
  a_judge_after_pass :
  assert property (judge_end |-> SEQ_W'(passes - judgements) != '0)
  else $error("list judged before its own compare pass ended");
`endif

`ifndef FORMAL
  a_no_judge_in_pass :
  assert property (!(judge_end && pass_end))
  else $error("judgement in the clock of a pass end");
`endif

  always @(posedge clk) begin
    if (checking) begin
      f_judge_rule :
      assert (!judge_end || judge_partial == !rule);
      f_judge_after_pass :
      assert (!judge_end || SEQ_W'(passes - judgements) != '0);
      f_no_judge_in_pass :
      assert (!(judge_end && pass_end));
    end
  end

  // ------------------------------------------------------------------
  // Judgement in arrival order, pass ends and the mode off
  // ------------------------------------------------------------------

  // Lists taken with the coincidence on, in arrival order, for the judgement order
  logic [SEQ_W-1:0] judge_lists_in;
  logic [MFB_INDEX_W+MFB_BEAM_W-1:0] judge_order[ORDER_DEPTH];

  wire judge_in = in_header && regs_coin_mode != 2'd0;
  wire [MFB_INDEX_W+MFB_BEAM_W-1:0] judge_next = judge_order[judgements[ORDER_PTR_W-1:0]];
  wire judge_in_order = judge_next == {judge_beam, judge_index};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) judge_lists_in <= '0;
    else judge_lists_in <= judge_lists_in + SEQ_W'(judge_in);
  end

  always_ff @(posedge clk) begin
    if (judge_in) begin
      judge_order[judge_lists_in[ORDER_PTR_W-1:0]] <= {
        topk_lst_rec[MFB_LH_BEAM_LSB+:MFB_BEAM_W], topk_lst_rec[MFB_LH_INDEX_LSB+:MFB_INDEX_W]
      };
    end
  end

`ifndef FORMAL
  a_judge_in_order :
  assert property (judge_end |-> judge_in_order)
  else $error("list (beam %0d, index 0x%h) judged out of arrival order", judge_beam, judge_index);
`endif

  // A pass ends only once its key reads, compares and write-backs are all done
`ifndef FORMAL
  a_pass_end_quiet :
  assert property (pass_end |-> pass_quiet)
  else $error("compare pass ended with key traffic still in flight");
`endif

  // With the mode off nothing is compared, judged or sent as a trigger by the stage
  wire off_quiet = regs_coin_mode != 2'd0 || !(coin_trg_valid || pass_end || judge_end);

`ifndef FORMAL
  a_off_quiet :
  assert property (off_quiet)
  else $error("pass, judgement or trigger with the coincidence off");
`endif

  always @(posedge clk) begin
    if (checking) begin
      f_judge_in_order :
      assert (!judge_end || judge_in_order);
      f_pass_end_quiet :
      assert (!pass_end || pass_quiet);
      f_off_quiet :
      assert (off_quiet);
    end
  end

endmodule
