// Running record check word, one 128-bit beat per clock
//
// The CRC-32/MPEG-2 step over a whole beat is linear in the running CRC and the beat, so each
// output bit is the parity of a fixed set of input bits. We work out that set for every bit at
// elaboration by running the bit-serial CRC over each input bit alone, which leaves one balanced
// XOR tree per bit in the netlist. Bytes enter in address order, most significant bit first.
module mfb_ctx_crc (
    clk,
    crc_valid,
    crc_first,
    crc_data,
    crc_value
);

  `include "mfb_defs.vh"

  localparam [MFB_CTX_CHECK_W-1:0] CRC_POLY = 32'h04C1_1DB7;
  localparam [MFB_CTX_CHECK_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam IN_W = MFB_CTX_CHECK_W + MFB_CTX_DATA_W;
  localparam LANES = MFB_CTX_DATA_W / 8;

  input wire clk;
  input wire crc_valid;
  input wire crc_first;
  input wire [MFB_CTX_DATA_W-1:0] crc_data;
  output reg [MFB_CTX_CHECK_W-1:0] crc_value;

  // Row r of the matrix selects the inputs {crc, data} whose parity is bit r of the next CRC
  function [MFB_CTX_CHECK_W*IN_W-1:0] crc_matrix;
    input [MFB_CTX_CHECK_W-1:0] poly;
    reg [IN_W-1:0] unit;
    reg [MFB_CTX_CHECK_W-1:0] crc;
    reg [MFB_CTX_DATA_W-1:0] data;
    reg feedback;
    integer column;
    integer lane;
    integer position;
    integer row;
    begin
      crc_matrix = {(MFB_CTX_CHECK_W * IN_W) {1'b0}};
      for (column = 0; column < IN_W; column = column + 1) begin
        unit = {IN_W{1'b0}};
        unit[column] = 1'b1;
        {crc, data} = unit;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          for (position = 7; position >= 0; position = position - 1) begin
            feedback = crc[MFB_CTX_CHECK_W-1] ^ data[8*lane+position];
            crc = {crc[MFB_CTX_CHECK_W-2:0], 1'b0} ^ (poly & {MFB_CTX_CHECK_W{feedback}});
          end
        end
        for (row = 0; row < MFB_CTX_CHECK_W; row = row + 1) begin
          crc_matrix[row*IN_W+column] = crc[row];
        end
      end
    end
  endfunction

  localparam [MFB_CTX_CHECK_W*IN_W-1:0] CRC_MATRIX = crc_matrix(CRC_POLY);

  // One beat
  wire [MFB_CTX_CHECK_W-1:0] crc_start = crc_first ? CRC_INIT : crc_value;
  wire [IN_W-1:0] crc_in = {crc_start, crc_data};
  wire [MFB_CTX_CHECK_W-1:0] crc_next;

  genvar gi;
  generate
    for (gi = 0; gi < MFB_CTX_CHECK_W; gi = gi + 1) begin : g_row
      assign crc_next[gi] = ^(crc_in & CRC_MATRIX[gi*IN_W+:IN_W]);
    end
  endgenerate

  always @(posedge clk) begin
    if (crc_valid) begin
      crc_value <= crc_next;
    end
  end

endmodule
