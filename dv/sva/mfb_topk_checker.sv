// Top-K checks: handshakes, list framing, count, order and discards
module mfb_topk_checker (
    clk,
    rst_n,
    clus_out_valid,
    clus_out_ready,
    clus_out_rec,
    clus_out_end,
    topk_lst_valid,
    topk_lst_ready,
    topk_lst_rec,
    topk_lst_first,
    topk_lst_last,
    topk_cnt_discard,
    topk_idle
);

`include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic clus_out_valid;
  input logic clus_out_ready;
  input logic [MFB_REC_W-1:0] clus_out_rec;
  input logic clus_out_end;
  input logic topk_lst_valid;
  input logic topk_lst_ready;
  input logic [MFB_REC_W-1:0] topk_lst_rec;
  input logic topk_lst_first;
  input logic topk_lst_last;
  input logic [5:0] topk_cnt_discard;
  input logic topk_idle;

  function automatic logic signed [MFB_SNR_W-1:0] snr(input logic [MFB_REC_W-1:0] rec);
    return rec[MFB_CR_SNR_LSB+:MFB_SNR_W];
  endfunction

  // List in progress on the output
  logic in_list;
  logic [7:0] announced;
  logic [7:0] sent;
  logic signed [MFB_SNR_W-1:0] previous;

  wire take_out = topk_lst_valid && topk_lst_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_list <= 1'b0;
      announced <= '0;
      sent <= '0;
      previous <= '0;
    end else if (take_out) begin
      if (topk_lst_first) begin
        announced <= topk_lst_rec[MFB_LH_COUNT_LSB+:8];
        sent <= '0;
      end else begin
        sent <= sent + 1'b1;
        previous <= snr(topk_lst_rec);
      end
      in_list <= !topk_lst_last;
    end
  end

  // Handshakes hold until taken
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      clus_out_valid && !clus_out_ready |=>
      clus_out_valid && $stable(clus_out_rec) && $stable(clus_out_end));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid && !topk_lst_ready |=>
      topk_lst_valid && $stable(topk_lst_rec) && $stable(topk_lst_first) && $stable(topk_lst_last));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(topk_lst_valid));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid |-> !$isunknown(topk_lst_rec));

  // A list is a header and then its announced number of candidates, by S/N best first
  a_first_is_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid |-> topk_lst_first == !in_list);

  a_record_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid |-> topk_lst_rec[MFB_REC_TYPE_LSB+:8] ==
      (topk_lst_first ? MFB_REC_TYPE_HEADER : MFB_REC_TYPE_CAND));

  a_count_at_most_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid && topk_lst_first |-> topk_lst_rec[MFB_LH_COUNT_LSB+:8] <= MFB_TOPK);

  a_empty_list_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid && topk_lst_first |->
      topk_lst_last == (topk_lst_rec[MFB_LH_COUNT_LSB+:8] == 0));

  a_last_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid && !topk_lst_first |-> topk_lst_last == (sent + 1'b1 == announced));

  a_best_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      topk_lst_valid && !topk_lst_first && sent != 0 |-> snr(topk_lst_rec) <= previous);

  a_discard_bound :
  assert property (@(posedge clk) disable iff (!rst_n) topk_cnt_discard <= MFB_TOPK);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) topk_idle |-> !topk_lst_valid);

  c_full_list :
  cover property (@(posedge clk) disable iff (!rst_n)
      take_out && topk_lst_last && !topk_lst_first && announced == MFB_TOPK);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) topk_cnt_discard != 0);

endmodule
