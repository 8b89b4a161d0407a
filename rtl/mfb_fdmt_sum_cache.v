// Sub-band caches of the second stage, two single-port buffers per sub-band. Read data fills one
// buffer while the adder reads the other, so no buffer is written and read in the same clock.
module mfb_fdmt_sum_cache (
    clk,
    cache_we,
    cache_addr,
    cache_wdata,
    read_valid,
    read_buf,
    read_addr,
    cache_rdata
);

  `include "mfb_fdmt_defs.vh"

  localparam S = FDMT_SUBBANDS;
  localparam BUFS = 2 * S;
  localparam AW = $clog2(FDMT_CACHE_BEATS);
  localparam DW = FDMT_AXI_DATA_W;

  input wire clk;

  input wire [BUFS-1:0] cache_we;
  input wire [AW-1:0] cache_addr;
  input wire [DW-1:0] cache_wdata;

  input wire read_valid;
  input wire [S-1:0] read_buf;
  input wire [S*AW-1:0] read_addr;
  output wire [S*DW-1:0] cache_rdata;

  genvar subband;
  genvar half;
  generate
    for (subband = 0; subband < S; subband = subband + 1) begin : g_subband
      wire [DW-1:0] half_rdata[0:1];
      reg read_buf_q;

      for (half = 0; half < 2; half = half + 1) begin : g_half
        localparam HALF_ID = half;
        wire write = cache_we[2*subband+half];
        wire read = read_valid && (read_buf[subband] == HALF_ID[0]);

        mfb_ram_sp #(
            .WIDTH (DW),
            .DEPTH (FDMT_CACHE_BEATS),
            .ADDR_W(AW)
        ) u_buffer (
            .clk      (clk),
            .ram_en   (write || read),
            .ram_we   (write),
            .ram_addr (write ? cache_addr : read_addr[subband*AW+:AW]),
            .ram_wdata(cache_wdata),
            .ram_rdata(half_rdata[half])
        );
      end

      always @(posedge clk) begin
        if (read_valid) begin
          read_buf_q <= read_buf[subband];
        end
      end

      assign cache_rdata[subband*DW+:DW] = read_buf_q ? half_rdata[1] : half_rdata[0];
    end
  endgenerate

endmodule
