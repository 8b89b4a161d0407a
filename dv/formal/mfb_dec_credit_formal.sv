// Slot credits of the decimator against a clustering FIFO of five entries and a free pipeline
module mfb_dec_credit_formal (
    input logic clk,
    input logic rst_n,
    input logic ingest_smp_valid,
    input logic [63:0] ingest_smp_data,
    input logic ingest_smp_pad,
    input logic ingest_smp_last,
    input logic ingest_smp_short,
    input logic ctx_ser_valid,
    input logic [82:0] ctx_ser_desc,
    input logic ctx_ser_bank,
    input logic time_slot_done,
    input logic bundle,
    input logic pop
);

`include "mfb_defs.vh"

  localparam int DEPTH = 5;

  logic [6:0] clus_fifo_free;
  logic dec_slot_valid;
  logic [3:0] fill;
  logic [7:0] in_flight;

  mfb_dec dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ingest_smp_valid(ingest_smp_valid),
      .ingest_smp_ready(),
      .ingest_smp_data (ingest_smp_data),
      .ingest_smp_pad  (ingest_smp_pad),
      .ingest_smp_last (ingest_smp_last),
      .ingest_smp_short(ingest_smp_short),
      .ctx_ser_valid   (ctx_ser_valid),
      .ctx_ser_ready   (),
      .ctx_ser_desc    (ctx_ser_desc),
      .ctx_ser_bank    (ctx_ser_bank),
      .clus_fifo_free  (clus_fifo_free),
      .time_slot_done  (time_slot_done),
      .dec_slot_valid  (dec_slot_valid),
      .dec_slot_level  (),
      .dec_slot_pos    (),
      .dec_slot_first  (),
      .dec_slot_last   (),
      .dec_slot_bank   (),
      .dec_slot_desc   (),
      .dec_slot_short  (),
      .dec_slot_pad    (),
      .dec_slot_data   (),
      .dec_idle        ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // A slot is done some time after it left, and may or may not leave a bundle in the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      fill      <= '0;
    end else begin
      in_flight <= in_flight + dec_slot_valid - time_slot_done;
      fill      <= fill + (time_slot_done && bundle) - (pop && fill != 0);
    end
  end

  assign clus_fifo_free = 7'(DEPTH) - 7'(fill);

  always_comb begin
    assume (!time_slot_done || in_flight != 0);
  end

  // Every slot in flight keeps a place, so the FIFO never overflows
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      assert (fill + in_flight + dec_slot_valid <= DEPTH);
    end
  end

endmodule
