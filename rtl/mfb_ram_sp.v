// Single-port RAM wrapper, one read or write a clock, read data one clock later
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
    output reg  [ WIDTH-1:0] ram_rdata
);

  // behavioural array, replaced by a macro in layout when over 4,096 bits
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata <= mem[ram_addr];
      end
    end
  end

endmodule
