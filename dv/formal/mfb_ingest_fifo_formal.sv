// FIFO bounds of the ingest against a free stream, free consumers and free register settings
module mfb_ingest_fifo_formal (
    input logic clk,
    input logic rst_n,
    input logic [63:0] s_axis_tdata,
    input logic [15:0] s_axis_tuser,
    input logic s_axis_tvalid,
    input logic s_axis_tlast,
    input logic regs_enable,
    input logic [3:0] regs_active_beams,
    input logic [10:0] regs_active_trials,
    input logic regs_bank_next,
    input logic regs_flush,
    input logic ingest_hdr_ready,
    input logic ingest_smp_ready
);

`include "mfb_defs.vh"

  logic s_axis_tready;
  logic ingest_hdr_valid;
  logic ingest_smp_valid;

  mfb_ingest dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tready     (s_axis_tready),
      .regs_enable       (regs_enable),
      .regs_active_beams (regs_active_beams),
      .regs_active_trials(regs_active_trials),
      .regs_bank_next    (regs_bank_next),
      .regs_flush        (regs_flush),
      .ingest_hdr_valid  (ingest_hdr_valid),
      .ingest_hdr_ready  (ingest_hdr_ready),
      .ingest_hdr_desc   (),
      .ingest_hdr_first  (),
      .ingest_smp_valid  (ingest_smp_valid),
      .ingest_smp_ready  (ingest_smp_ready),
      .ingest_smp_data   (),
      .ingest_smp_pad    (),
      .ingest_smp_last   (),
      .ingest_smp_short  (),
      .ingest_bset_start (),
      .ingest_bset_bank  (),
      .ingest_bank_next  (),
      .ingest_cnt_short  (),
      .ingest_cnt_long   (),
      .ingest_cnt_range  (),
      .ingest_cnt_order  (),
      .ingest_cnt_missing(),
      .ingest_idle       ()
  );

  // Reset once at the start
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // Neither FIFO ever holds more than its depth
  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      assert (dut.smp_count <= 7'd64);
      assert (!dut.smp_push || dut.smp_count < 7'd64);
      assert (dut.hdr_count <= 3'd4);
      assert (!(dut.hdr_valid_s1 && dut.hdr_count == 3'd4) || (ingest_hdr_valid && ingest_hdr_ready));
      assert (!dut.hold_valid || !s_axis_tready);
    end
  end

endmodule
