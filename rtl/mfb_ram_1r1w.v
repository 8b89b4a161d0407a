// One-read one-write RAM wrapper, read data one clock later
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
    output reg  [ WIDTH-1:0] ram_rdata
);

  // behavioural array; a read of the address being written returns the old word
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_we) begin
      mem[ram_waddr] <= ram_wdata;
    end
    if (ram_re) begin
      ram_rdata <= mem[ram_raddr];
    end
  end

endmodule
