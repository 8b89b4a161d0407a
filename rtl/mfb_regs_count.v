// Saturating event counters with a common clear and a read port
module mfb_regs_count (
    clk,
    rst_n,
    regs_count_clear,
    regs_count_index,
    regs_count_value,
    ingest_cnt_short,
    ingest_cnt_long,
    ingest_cnt_range,
    ingest_cnt_order,
    ingest_cnt_missing,
    ctx_cnt_axi_err,
    ctx_cnt_absent,
    peak_cnt_cand,
    time_cnt_gap,
    time_cnt_block,
    clus_cnt_early,
    clus_cnt_carry_full,
    clus_cnt_forced,
    topk_cnt_discard,
    out_cnt_list,
    out_cnt_list_drop,
    out_cnt_cand_drop,
    out_cnt_trig,
    out_cnt_trig_drop,
    out_cnt_trig_veto,
    out_cnt_axi_err,
    coin_cnt_flag,
    coin_cnt_drop,
    coin_cnt_partial
);

  `include "mfb_defs.vh"

  localparam COUNTERS = 24;
  localparam COUNTER_W = 32;

  // Counter numbers, in address order
  localparam CNT_BLOCK = 0;
  localparam CNT_GAP = 1;
  localparam CNT_SHORT = 2;
  localparam CNT_LONG = 3;
  localparam CNT_RANGE = 4;
  localparam CNT_ORDER = 5;
  localparam CNT_MISSING = 6;
  localparam CNT_CTX_ERR = 7;
  localparam CNT_CTX_ABSENT = 8;
  localparam CNT_CAND = 9;
  localparam CNT_EARLY = 10;
  localparam CNT_CARRY_FULL = 11;
  localparam CNT_FORCED = 12;
  localparam CNT_DISCARD = 13;
  localparam CNT_LIST = 14;
  localparam CNT_LIST_DROP = 15;
  localparam CNT_CAND_DROP = 16;
  localparam CNT_TRIG = 17;
  localparam CNT_TRIG_DROP = 18;
  localparam CNT_RING_ERR = 19;
  localparam CNT_COIN_FLAG = 20;
  localparam CNT_COIN_DROP = 21;
  localparam CNT_COIN_VETO = 22;
  localparam CNT_COIN_PARTIAL = 23;

  input wire clk;
  input wire rst_n;
  input wire regs_count_clear;
  input wire [4:0] regs_count_index;
  output reg [COUNTER_W-1:0] regs_count_value;

  // Counter events
  input wire ingest_cnt_short;
  input wire ingest_cnt_long;
  input wire ingest_cnt_range;
  input wire ingest_cnt_order;
  input wire [10:0] ingest_cnt_missing;
  input wire ctx_cnt_axi_err;
  input wire ctx_cnt_absent;
  input wire peak_cnt_cand;
  input wire time_cnt_gap;
  input wire time_cnt_block;
  input wire clus_cnt_early;
  input wire clus_cnt_carry_full;
  input wire clus_cnt_forced;
  input wire [5:0] topk_cnt_discard;
  input wire out_cnt_list;
  input wire out_cnt_list_drop;
  input wire [7:0] out_cnt_cand_drop;
  input wire out_cnt_trig;
  input wire out_cnt_trig_drop;
  input wire out_cnt_trig_veto;
  input wire out_cnt_axi_err;
  input wire [MFB_COIN_COUNT_W-1:0] coin_cnt_flag;
  input wire [MFB_COIN_COUNT_W-1:0] coin_cnt_drop;
  input wire coin_cnt_partial;

  reg [COUNTER_W-1:0] counter[0:COUNTERS-1];

  wire [COUNTER_W-1:0] counter_step[0:COUNTERS-1];
  assign counter_step[CNT_BLOCK] = {31'd0, time_cnt_block};
  assign counter_step[CNT_GAP] = {31'd0, time_cnt_gap};
  assign counter_step[CNT_SHORT] = {31'd0, ingest_cnt_short};
  assign counter_step[CNT_LONG] = {31'd0, ingest_cnt_long};
  assign counter_step[CNT_RANGE] = {31'd0, ingest_cnt_range};
  assign counter_step[CNT_ORDER] = {31'd0, ingest_cnt_order};
  assign counter_step[CNT_MISSING] = {21'd0, ingest_cnt_missing};
  assign counter_step[CNT_CTX_ERR] = {31'd0, ctx_cnt_axi_err};
  assign counter_step[CNT_CTX_ABSENT] = {31'd0, ctx_cnt_absent};
  assign counter_step[CNT_CAND] = {31'd0, peak_cnt_cand};
  assign counter_step[CNT_EARLY] = {31'd0, clus_cnt_early};
  assign counter_step[CNT_CARRY_FULL] = {31'd0, clus_cnt_carry_full};
  assign counter_step[CNT_FORCED] = {31'd0, clus_cnt_forced};
  assign counter_step[CNT_DISCARD] = {26'd0, topk_cnt_discard};
  assign counter_step[CNT_LIST] = {31'd0, out_cnt_list};
  assign counter_step[CNT_LIST_DROP] = {31'd0, out_cnt_list_drop};
  assign counter_step[CNT_CAND_DROP] = {24'd0, out_cnt_cand_drop};
  assign counter_step[CNT_TRIG] = {31'd0, out_cnt_trig};
  assign counter_step[CNT_TRIG_DROP] = {31'd0, out_cnt_trig_drop};
  assign counter_step[CNT_RING_ERR] = {31'd0, out_cnt_axi_err};
  assign counter_step[CNT_COIN_FLAG] = {{(COUNTER_W - MFB_COIN_COUNT_W) {1'b0}}, coin_cnt_flag};
  assign counter_step[CNT_COIN_DROP] = {{(COUNTER_W - MFB_COIN_COUNT_W) {1'b0}}, coin_cnt_drop};
  assign counter_step[CNT_COIN_VETO] = {31'd0, out_cnt_trig_veto};
  assign counter_step[CNT_COIN_PARTIAL] = {31'd0, coin_cnt_partial};

  genvar count_index;
  generate
    for (count_index = 0; count_index < COUNTERS; count_index = count_index + 1) begin : g_counter
      wire [COUNTER_W:0] sum = {1'b0, counter[count_index]} + {1'b0, counter_step[count_index]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter[count_index] <= {COUNTER_W{1'b0}};
        end else if (regs_count_clear) begin
          counter[count_index] <= {COUNTER_W{1'b0}};
        end else if (sum[COUNTER_W]) begin
          counter[count_index] <= {COUNTER_W{1'b1}};
        end else begin
          counter[count_index] <= sum[COUNTER_W-1:0];
        end
      end
    end
  endgenerate

  // Read port
  integer count_read;

  always @* begin
    regs_count_value = {COUNTER_W{1'b0}};
    for (count_read = 0; count_read < COUNTERS; count_read = count_read + 1) begin
      if (regs_count_index == count_read[4:0]) begin
        regs_count_value = counter[count_read];
      end
    end
  end

endmodule
