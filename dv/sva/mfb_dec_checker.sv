// Decimator checks: input handshakes, slots per series, post-order start and slot credits
module mfb_dec_checker (
    clk,
    rst_n,
    ingest_smp_valid,
    ingest_smp_ready,
    ingest_smp_data,
    ingest_smp_pad,
    ingest_smp_last,
    ctx_ser_valid,
    ctx_ser_ready,
    ctx_ser_desc,
    ctx_ser_bank,
    clus_fifo_free,
    time_slot_done,
    dec_slot_valid,
    dec_slot_level,
    dec_slot_pos,
    dec_slot_first,
    dec_slot_last,
    dec_slot_bank,
    dec_slot_desc,
    dec_idle
);

`include "mfb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ingest_smp_valid;
  input logic ingest_smp_ready;
  input logic [63:0] ingest_smp_data;
  input logic ingest_smp_pad;
  input logic ingest_smp_last;
  input logic ctx_ser_valid;
  input logic ctx_ser_ready;
  input logic [MFB_DESC_W-1:0] ctx_ser_desc;
  input logic ctx_ser_bank;
  input logic [6:0] clus_fifo_free;
  input logic time_slot_done;
  input logic dec_slot_valid;
  input logic [MFB_LEVEL_W-1:0] dec_slot_level;
  input logic [MFB_POS_W-1:0] dec_slot_pos;
  input logic dec_slot_first;
  input logic dec_slot_last;
  input logic dec_slot_bank;
  input logic [MFB_DESC_W-1:0] dec_slot_desc;
  input logic dec_idle;

  // Slots of the series in progress, and slots not yet seen by the time unit
  int series_slots;
  int in_flight;
  logic in_series;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      series_slots <= 0;
      in_series    <= 1'b0;
      in_flight    <= 0;
    end else begin
      if (dec_slot_valid) begin
        series_slots <= dec_slot_last ? 0 : series_slots + 1;
        in_series    <= !dec_slot_last;
      end
      in_flight <= in_flight + int'(dec_slot_valid) - int'(time_slot_done);
    end
  end

  // Inputs held until taken
  a_smp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ingest_smp_valid && !ingest_smp_ready |=> !rst_n ||
      (ingest_smp_valid && $stable(ingest_smp_data) && $stable(ingest_smp_pad) &&
       $stable(ingest_smp_last)));

  a_ser_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ctx_ser_valid && !ctx_ser_ready |=> !rst_n ||
      (ctx_ser_valid && $stable(ctx_ser_desc) && $stable(ctx_ser_bank)));

  // Series framing
  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid |-> dec_slot_first == !in_series);

  a_first_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid && dec_slot_first |-> dec_slot_level == 0 && dec_slot_pos == 0);

  a_slots_per_series :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid && dec_slot_last |-> series_slots == MFB_SLOTS - 1);

  a_last_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid && dec_slot_last |-> dec_slot_level == MFB_LEVELS - 1 &&
      dec_slot_pos == (MFB_BLOCK >> (MFB_LEVELS - 1)) - 1);

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid |-> dec_slot_level < MFB_LEVELS &&
      dec_slot_pos < (MFB_BLOCK >> dec_slot_level));

  a_bank_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid && !dec_slot_first |-> $stable(dec_slot_bank));

  // Credits
  a_credit_never_negative :
  assert property (@(posedge clk) disable iff (!rst_n) time_slot_done |-> in_flight > 0);

  a_credit_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_slot_valid |-> $past(in_flight) < $past(clus_fifo_free));

  a_idle_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_idle |-> !in_series && in_flight == 0 && !dec_slot_valid);

  c_series_done : cover property (@(posedge clk) disable iff (!rst_n) dec_slot_valid && dec_slot_last);
  c_credit_stall : cover property (@(posedge clk) disable iff (!rst_n)
    in_series && in_flight >= clus_fifo_free);

endmodule
