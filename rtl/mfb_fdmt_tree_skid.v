// Register slice between two tree stages, a held row and a spare behind a registered ready
module mfb_fdmt_tree_skid (
    clk,
    rst_n,
    up_valid,
    up_ready,
    up_data,
    down_valid,
    down_ready,
    down_data,
    skid_empty_next
);

  parameter WIDTH = 16;

  input wire clk;
  input wire rst_n;
  input wire up_valid;
  output wire up_ready;
  input wire [WIDTH-1:0] up_data;
  output reg down_valid;
  input wire down_ready;
  output reg [WIDTH-1:0] down_data;
  output wire skid_empty_next;

  reg spare_valid;
  reg [WIDTH-1:0] spare_data;

  assign up_ready = !spare_valid;

  wire take = up_valid && !spare_valid;
  wire free = !down_valid || down_ready;

  assign skid_empty_next = free ? !(spare_valid || take) : !down_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else if (free) begin
      down_valid  <= spare_valid || take;
      spare_valid <= 1'b0;
    end else if (take) begin
      spare_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (free) begin
      down_data <= spare_valid ? spare_data : up_data;
    end else if (take) begin
      spare_data <= up_data;
    end
  end

endmodule
