// Small flop FIFO at the output of a tree stage, with its fill count for the stage's credits
module mfb_fdmt_tree_fifo (
    clk,
    rst_n,
    fifo_push,
    fifo_wdata,
    fifo_pop,
    fifo_valid,
    fifo_rdata,
    fifo_count
);

  parameter WIDTH = 16;
  parameter DEPTH = 4;
  parameter ADDR_W = 2;

  localparam COUNT_W = ADDR_W + 1;

  input wire clk;
  input wire rst_n;
  input wire fifo_push;
  input wire [WIDTH-1:0] fifo_wdata;
  input wire fifo_pop;
  output reg fifo_valid;
  output reg [WIDTH-1:0] fifo_rdata;
  output reg [COUNT_W-1:0] fifo_count;

  reg [WIDTH-1:0] entry[0:DEPTH-1];
  reg [ADDR_W-1:0] head;
  reg [ADDR_W-1:0] tail;

  wire [ADDR_W-1:0] head_plus = head + 1'b1;
  wire [COUNT_W-1:0] count_next = fifo_count + {{(COUNT_W - 1) {1'b0}}, fifo_push} -
      {{(COUNT_W - 1) {1'b0}}, fifo_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {ADDR_W{1'b0}};
      tail <= {ADDR_W{1'b0}};
      fifo_count <= {COUNT_W{1'b0}};
      fifo_valid <= 1'b0;
    end else begin
      if (fifo_push) begin
        tail <= tail + 1'b1;
      end
      if (fifo_pop) begin
        head <= head_plus;
      end
      fifo_count <= count_next;
      fifo_valid <= (count_next != {COUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      entry[tail] <= fifo_wdata;
    end
  end

  // The head word is registered a clock ahead, so that no read multiplexer sits between the flop
  // and a stage's output. A push into the entry that becomes the head is passed straight through.
  // The pop comes late in the clock, so it only picks between the two candidates.
  wire [WIDTH-1:0] stay_word = (fifo_push && (tail == head)) ? fifo_wdata : fifo_rdata;
  wire [WIDTH-1:0] move_word = (fifo_push && (tail == head_plus)) ? fifo_wdata : entry[head_plus];

  always @(posedge clk) begin
    fifo_rdata <= fifo_pop ? move_word : stay_word;
  end

endmodule
