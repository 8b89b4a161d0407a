// FDMT output framing checks: both handshakes, block framing and the beat buffer
module mfb_fdmt_out_checker (
    clk,
    rst_n,
    sum_valid,
    sum_ready,
    sum_sample,
    sum_first,
    sum_last,
    sum_beam,
    sum_trial,
    sum_index,
    sum_restart,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    out_idle,
    count
);

  `include "mfb_fdmt_defs.vh"

  localparam DEPTH = 2;

  input logic clk;
  input logic rst_n;
  input logic sum_valid;
  input logic sum_ready;
  input logic [15:0] sum_sample;
  input logic sum_first;
  input logic sum_last;
  input logic [FDMT_BEAM_W-1:0] sum_beam;
  input logic [FDMT_OH_TRIAL_W-1:0] sum_trial;
  input logic [63:0] sum_index;
  input logic sum_restart;
  input logic [63:0] m_axis_tdata;
  input logic [15:0] m_axis_tuser;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic m_axis_tlast;
  input logic out_idle;
  input logic [1:0] count;

  // Nothing is checked until a first reset has been seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  wire take = sum_valid && sum_ready;
  wire pop = m_axis_tvalid && m_axis_tready;
  wire pop_header = pop && m_axis_tuser[FDMT_OH_HEADER_BIT];
  wire pop_data = pop && !m_axis_tuser[FDMT_OH_HEADER_BIT];

  // Samples in a block from the sum unit, and data beats in a block on the stream
  int samples_taken;
  int beats_sent;
  logic block_in;
  logic block_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_taken <= 0;
      beats_sent <= 0;
      block_in <= 1'b0;
      block_out <= 1'b0;
    end else if (reset_seen) begin
      if (take) begin
        samples_taken <= sum_last ? 0 : (sum_first ? 1 : samples_taken + 1);
        block_in <= !sum_last;
      end
      if (pop_header) begin
        beats_sent <= 0;
        block_out  <= 1'b1;
      end else if (pop_data) begin
        beats_sent <= beats_sent + 1;
        if (m_axis_tlast) block_out <= 1'b0;
      end
    end
  end

  // The sum unit holds a sample until it is taken and sends whole blocks
  assert property (sum_valid && !sum_ready |=> sum_valid && $stable(
      {sum_sample, sum_first, sum_last, sum_beam, sum_trial, sum_index, sum_restart}
  ))
  else $error("sum sample changed before it was taken");

  assert property (take |-> sum_first == !block_in)
  else $error("block start out of step: first %0d with a block open %0d", sum_first, block_in);

  assert property (take |-> sum_last == (samples_taken == FDMT_BLOCK - 1 ||
                                         (sum_first && FDMT_BLOCK == 1)))
  else $error("block of %0d samples", samples_taken + 1);

  // The stream holds a beat until the bank takes it
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else $error("output beat changed before it was taken");

  // Framing in the bank's format: a header, then FDMT_OUT_BEATS data beats, tlast on the last
  assert property (pop_header |-> !block_out)
  else $error("header after %0d data beats of an open block", beats_sent);

  assert property (pop_data |-> block_out)
  else $error("data beat outside a block");

  assert property (pop_data |-> m_axis_tlast == (beats_sent == FDMT_OUT_BEATS - 1))
  else $error("tlast %0d on data beat %0d", m_axis_tlast, beats_sent);

  assert property (pop_data |-> m_axis_tuser == '0)
  else $error("data beat carries tuser 0x%04x", m_axis_tuser);

  assert property (pop_header |-> m_axis_tuser[15] == 1'b0 &&
                   m_axis_tuser[FDMT_OH_BEAM_LSB+:FDMT_OH_BEAM_W] < FDMT_BEAMS &&
                   m_axis_tuser[FDMT_OH_TRIAL_LSB+:FDMT_OH_TRIAL_W] < FDMT_TRIALS)
  else $error("header fields out of range: tuser 0x%04x", m_axis_tuser);

  assert property (pop_header |-> m_axis_tdata[FDMT_BLOCK_W-1:0] == '0)
  else $error("block index 0x%016x is not a multiple of the block", m_axis_tdata);

  // Beat buffer
  assert property (count <= DEPTH)
  else $error("beat buffer holds %0d", count);

  assert property (m_axis_tvalid == (count != 0))
  else $error("tvalid out of step with the beat buffer");

  assert property (sum_ready |-> count < DEPTH)
  else $error("sample taken with %0d beats buffered", count);

  assert property (out_idle |-> !m_axis_tvalid && !block_in)
  else $error("idle with beats or a block open");

  // Corner cases reached
  cover property (m_axis_tvalid && !m_axis_tready && count == DEPTH);
  cover property (sum_valid && !sum_ready);
  cover property (take && sum_first && sum_restart);
  cover property (pop && m_axis_tlast ##1 pop_header);

  // Nothing is offered or taken while in reset. The check samples on the falling edge once
  // the reset has been low at a rising edge, so that it has reached every flop.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= !rst_n;

  always @(negedge clk) begin
    if (!rst_n && reset_held) begin
      assert (!m_axis_tvalid && !sum_ready)
      else $error("output framing active during reset");
    end
  end

endmodule
