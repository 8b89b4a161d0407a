// Saturating counters of the controller's registers, checked over one clock from every state
module mfb_vrb_regs_count_formal (
    clk,
    rst_n,
    counter_clear,
    counter_words,
    in_cnt_framing,
    in_cnt_room,
    in_cnt_late,
    in_cnt_gap,
    in_cnt_idle,
    wr_cnt_pkt,
    wr_cnt_err,
    trig_cnt_queued,
    trig_cnt_drop,
    rd_cnt_rd_err,
    dump_cnt_dump,
    dump_cnt_cut,
    dump_cnt_state_valid,
    dump_cnt_state
);

  `include "mfb_vrb_defs.vh"

  localparam COUNTER_W = 32;
  localparam SLOTS = 32;

  input logic clk;
  input logic rst_n;
  input logic counter_clear;
  input logic [SLOTS*COUNTER_W-1:0] counter_words;
  input logic [1:0] in_cnt_framing;
  input logic in_cnt_room;
  input logic in_cnt_late;
  input logic in_cnt_gap;
  input logic in_cnt_idle;
  input logic wr_cnt_pkt;
  input logic wr_cnt_err;
  input logic trig_cnt_queued;
  input logic trig_cnt_drop;
  input logic rd_cnt_rd_err;
  input logic dump_cnt_dump;
  input logic dump_cnt_cut;
  input logic dump_cnt_state_valid;
  input logic [VRB_STATE_W-1:0] dump_cnt_state;

  `include "mfb_vrb_regs_steps.svh"

  // The state before the first clock is free, so the check covers every value a counter can hold
  logic checked = 1'b0;
  logic clear_q;
  logic [SLOTS*COUNTER_W-1:0] words_q;
  logic [2*VRB_COUNTERS-1:0] steps_q;

  always_ff @(posedge clk) begin
    checked <= 1'b1;
    clear_q <= counter_clear;
    words_q <= counter_words;
    steps_q <= counter_steps;
  end

  always_comb begin
    assume (rst_n);
  end

  genvar count_index;
  generate
    for (count_index = 0; count_index < VRB_COUNTERS; count_index = count_index + 1) begin : g_count
      wire [COUNTER_W:0] last = {1'b0, words_q[count_index*COUNTER_W+:COUNTER_W]};
      wire [COUNTER_W:0] step = {{(COUNTER_W - 1) {1'b0}}, steps_q[2*count_index+:2]};
      wire [COUNTER_W:0] sum = last + step;
      wire [COUNTER_W-1:0] expected = clear_q ? '0 : sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];

      always_ff @(posedge clk) begin
        if (checked) begin
          assert (counter_words[count_index*COUNTER_W+:COUNTER_W] == expected);
        end
      end
    end
  endgenerate

endmodule

bind mfb_vrb_regs mfb_vrb_regs_count_formal u_count_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .counter_clear(counter_clear),
    .counter_words(counter_words),
    .in_cnt_framing(in_cnt_framing),
    .in_cnt_room(in_cnt_room),
    .in_cnt_late(in_cnt_late),
    .in_cnt_gap(in_cnt_gap),
    .in_cnt_idle(in_cnt_idle),
    .wr_cnt_pkt(wr_cnt_pkt),
    .wr_cnt_err(wr_cnt_err),
    .trig_cnt_queued(trig_cnt_queued),
    .trig_cnt_drop(trig_cnt_drop),
    .rd_cnt_rd_err(rd_cnt_rd_err),
    .dump_cnt_dump(dump_cnt_dump),
    .dump_cnt_cut(dump_cnt_cut),
    .dump_cnt_state_valid(dump_cnt_state_valid),
    .dump_cnt_state(dump_cnt_state)
);
