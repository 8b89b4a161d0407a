// One-read one-write RAM wrapper, read data one clock later and held until the next read.
// An array of up to 4,096 bits is built from flops. A larger one is tiled from the
// platform's register file macros, 32 words deep for short arrays and 64 otherwise,
// with the row of a read registered to steer the read data.
module mfb_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ram_we,
    input  wire [ADDR_W-1:0] ram_waddr,
    input  wire [ WIDTH-1:0] ram_wdata,
    input  wire              ram_re,
    input  wire [ADDR_W-1:0] ram_raddr,
    output wire [ WIDTH-1:0] ram_rdata
);

  localparam FLOP_BITS = 4096;

  // macro tiling
  localparam SHORT = (DEPTH <= 32) ? 1 : 0;
  localparam MACRO_DEPTH = SHORT ? 32 : 64;
  localparam MACRO_WIDTH = SHORT ? 46 : 64;
  localparam MACRO_ADDR_W = SHORT ? 5 : 6;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam TILE_W = COLS * MACRO_WIDTH;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // a read of the address being written returns the old word
      always @(posedge clk) begin
        if (ram_we) begin
          mem[ram_waddr] <= ram_wdata;
        end
        if (ram_re) begin
          rdata_q <= mem[ram_raddr];
        end
      end

      assign ram_rdata = rdata_q;
    end else begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [       ROW_W-1:0] read_row;
      wire [       ROW_W-1:0] write_row;
      wire [      TILE_W-1:0] tile_wdata;
      wire [ ROWS*TILE_W-1:0] tile_rdata;

      // word address within a macro, and the row of macros
      if (ADDR_W > MACRO_ADDR_W) begin : g_rows
        assign macro_raddr = ram_raddr[MACRO_ADDR_W-1:0];
        assign macro_waddr = ram_waddr[MACRO_ADDR_W-1:0];
        assign read_row = ram_raddr[ADDR_W-1-:ROW_W];
        assign write_row = ram_waddr[ADDR_W-1-:ROW_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
        assign macro_raddr = ram_raddr;
        assign macro_waddr = ram_waddr;
        assign read_row = {ROW_W{1'b0}};
        assign write_row = {ROW_W{1'b0}};
      end else begin : g_short_addr
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_raddr};
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, ram_waddr};
        assign read_row = {ROW_W{1'b0}};
        assign write_row = {ROW_W{1'b0}};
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
        wire row_we = ram_we && (write_row == ROW_ID);
        wire row_re = ram_re && (read_row == ROW_ID);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (SHORT) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      // read row steering
      if (ROWS > 1) begin : g_steer
        reg [ROW_W-1:0] read_row_q;

        always @(posedge clk) begin
          if (ram_re) begin
            read_row_q <= read_row;
          end
        end

        assign ram_rdata = tile_rdata[read_row_q*TILE_W+:WIDTH];
      end else begin : g_no_steer
        assign ram_rdata = tile_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
