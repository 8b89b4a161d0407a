// Iterative restoring divider for the normalizer reciprocals
//
// Computes floor(2^24 / divisor) one quotient bit per clock, from the top bit down, with a 33-bit
// partial remainder. A result takes RECIP_W clocks after the start and the divider takes the
// next start in the clock after done.
module mfb_norm_div (
    clk,
    rst_n,
    div_start,
    div_divisor,
    div_busy,
    div_done,
    div_quotient
);

  `include "mfb_defs.vh"

  localparam REM_W = MFB_STAT_W + 1;
  localparam STEP_W = 5;
  localparam [STEP_W-1:0] LAST_STEP = MFB_RECIP_W - 1;

  input wire clk;
  input wire rst_n;
  input wire div_start;
  input wire [MFB_STAT_W-1:0] div_divisor;
  output reg div_busy;
  output reg div_done;
  output reg [MFB_RECIP_W-1:0] div_quotient;

  reg  [MFB_STAT_W-1:0] div_denom;
  // The remainder stays below the divisor, so its top bit is only needed in the trial
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     REM_W-1:0] div_rem;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [    STEP_W-1:0] div_step;

  // The dividend 2^24 has a single one, which enters at the first step
  reg                   div_first;
  wire [     REM_W-1:0] div_trial_rem = {div_rem[REM_W-2:0], div_first};
  wire [       REM_W:0] div_diff = {1'b0, div_trial_rem} - {2'b00, div_denom};
  wire                  div_fits = !div_diff[REM_W];

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_busy <= 1'b0;
      div_done <= 1'b0;
      div_step <= {STEP_W{1'b0}};
    end else begin
      div_done <= 1'b0;
      if (div_start && !div_busy) begin
        div_busy <= 1'b1;
        div_step <= {STEP_W{1'b0}};
      end else if (div_busy) begin
        div_step <= div_step + 1'b1;
        if (div_step == LAST_STEP) begin
          div_busy <= 1'b0;
          div_done <= 1'b1;
        end
      end
    end
  end

  // Datapath
  always @(posedge clk) begin
    if (div_start && !div_busy) begin
      div_denom <= div_divisor;
      div_rem <= {REM_W{1'b0}};
      div_first <= 1'b1;
      div_quotient <= {MFB_RECIP_W{1'b0}};
    end else if (div_busy) begin
      div_rem <= div_fits ? div_diff[REM_W-1:0] : div_trial_rem;
      div_first <= 1'b0;
      div_quotient <= {div_quotient[MFB_RECIP_W-2:0], div_fits};
    end
  end

endmodule
