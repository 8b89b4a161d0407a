// Single-port RAM wrapper, one read or write a clock, read data valid the clock after a read.
// An array of up to 4,096 bits is built from flops. A larger one is tiled from the
// platform's single-port macros, 128x64 up to 128 words, 256x32 up to 1,024 words and
// 2048x39 beyond, with the row of a read registered to steer the read data. The read
// data of a macro is undefined after a write, so no reader may rely on it past the
// clock after its read.
module mfb_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_en,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_addr,
    input  wire [ WIDTH-1:0] ram_wdata,
    output wire [ WIDTH-1:0] ram_rdata
);

  localparam FLOP_BITS = 4096;

  // macro tiling
  localparam [1:0] KIND_128X64 = 2'd0;
  localparam [1:0] KIND_256X32 = 2'd1;
  localparam [1:0] KIND_2048X39 = 2'd2;
  localparam [1:0] KIND = (DEPTH <= 128) ? KIND_128X64 : (DEPTH <= 1024) ? KIND_256X32 : KIND_2048X39;
  localparam MACRO_DEPTH = (KIND == KIND_128X64) ? 128 : (KIND == KIND_256X32) ? 256 : 2048;
  localparam MACRO_WIDTH = (KIND == KIND_128X64) ? 64 : (KIND == KIND_256X32) ? 32 : 39;
  localparam MACRO_ADDR_W = (KIND == KIND_128X64) ? 7 : (KIND == KIND_256X32) ? 8 : 11;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam TILE_W = COLS * MACRO_WIDTH;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem[ram_addr] <= ram_wdata;
          end else begin
            rdata_q <= mem[ram_addr];
          end
        end
      end

      assign ram_rdata = rdata_q;
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [       ROW_W-1:0] access_row;
      wire [      TILE_W-1:0] tile_wdata;
      wire [ ROWS*TILE_W-1:0] tile_rdata;

      // word address within a macro, and the row of macros
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_addr = ram_addr[MACRO_ADDR_W-1:0];
        assign access_row = ram_addr[ADDR_W-1-:ROW_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
        assign macro_addr = ram_addr;
        assign access_row = {ROW_W{1'b0}};
      end else begin : g_short_addr
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_addr};
        assign access_row = {ROW_W{1'b0}};
      end

      if (TILE_W > WIDTH) begin : g_pad
        assign tile_wdata = {{(TILE_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_no_pad
        assign tile_wdata = ram_wdata;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;
        wire row_en = ram_en && (access_row == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (KIND == KIND_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (ram_we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // read row steering
      if (ROWS > 1) begin : g_steer
        reg [ROW_W-1:0] read_row_q;

        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            read_row_q <= access_row;
          end
        end

        assign ram_rdata = tile_rdata[read_row_q*TILE_W+:WIDTH];
      end else begin : g_no_steer
        assign ram_rdata = tile_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
