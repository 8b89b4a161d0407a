// Single-port RAM of any depth that is a multiple of 16, built from power-of-two parts
//
// Each set bit of the depth gives one part behind the single-port wrapper, placed at an aligned
// offset, so that no part has a row of macros or flops past the end of its array. The part of a
// read is registered to steer the read data, which keeps the wrapper's timing.
module mfb_fdmt_tree_ram (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  parameter WIDTH = 16;
  parameter DEPTH = 48;
  parameter ADDR_W = 6;

  localparam PARTS = ADDR_W + 1;
  localparam [ADDR_W+1:0] DEPTH_BITS = DEPTH[ADDR_W+1:0];

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [ADDR_W-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output reg [WIDTH-1:0] ram_rdata;

  // Only the bits of the parts that the depth has are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W+1:4] wide_addr = {2'b00, ram_addr[ADDR_W-1:4]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PARTS-1:0] part_hit;
  wire [PARTS*WIDTH-1:0] part_rdata;
  reg [PARTS-1:0] read_part;

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      if (DEPTH_BITS[part] && (part >= 4)) begin : g_used
        // The part of 2^part words sits where the depth's higher bits put it
        assign part_hit[part] = (wide_addr[ADDR_W+1:part+1] == DEPTH_BITS[ADDR_W+1:part+1]) &&
            !wide_addr[part];

        mfb_ram_sp #(
            .WIDTH (WIDTH),
            .DEPTH (1 << part),
            .ADDR_W(part)
        ) u_part (
            .clk      (clk),
            .ram_en   (ram_en && part_hit[part]),
            .ram_we   (ram_we),
            .ram_addr (ram_addr[part-1:0]),
            .ram_wdata(ram_wdata),
            .ram_rdata(part_rdata[part*WIDTH+:WIDTH])
        );
      end else begin : g_unused
        assign part_hit[part] = 1'b0;
        assign part_rdata[part*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ram_en && !ram_we) begin
      read_part <= part_hit;
    end
  end

  integer select;
  always @(*) begin
    ram_rdata = {WIDTH{1'b0}};
    for (select = 0; select < PARTS; select = select + 1) begin
      if (read_part[select]) begin
        ram_rdata = ram_rdata | part_rdata[select*WIDTH+:WIDTH];
      end
    end
  end

endmodule
