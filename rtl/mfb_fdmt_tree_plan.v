// One plan table of a tree stage, read in entry order ahead of its use
//
// The table is read round and round in entry order, one spectrum per pass, into a queue of four
// entries, so that a stage can take one entry a clock while the reads look only at registered
// state. A write to any table of the stage flushes the queue and starts the next pass at entry
// zero. Writes come only while the block is idle.
module mfb_fdmt_tree_plan (
    clk,
    rst_n,
    plan_flush,
    plan_we,
    plan_waddr,
    plan_wdata,
    plan_pop,
    plan_valid,
    plan_valid_next,
    plan_data,
    plan_first,
    plan_last
);

  parameter WIDTH = 28;
  parameter ENTRIES = 64;
  parameter ADDR_W = 6;

  localparam LAST_ENTRY_NUM = ENTRIES - 1;
  localparam [ADDR_W-1:0] LAST_ENTRY = LAST_ENTRY_NUM[ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire plan_flush;
  input wire plan_we;
  input wire [ADDR_W-1:0] plan_waddr;
  input wire [WIDTH-1:0] plan_wdata;
  input wire plan_pop;
  output wire plan_valid;
  output wire plan_valid_next;
  output wire [WIDTH-1:0] plan_data;
  output wire plan_first;
  output wire plan_last;

  reg [ADDR_W-1:0] read_addr;
  reg read_pending;
  reg read_first;
  reg read_last;
  reg [2:0] queue_count;
  reg [1:0] queue_head;
  reg [1:0] queue_tail;
  reg [WIDTH-1:0] queue_data[0:3];
  reg queue_first[0:3];
  reg queue_last[0:3];

  wire [WIDTH-1:0] ram_rdata;
  wire [2:0] claimed = queue_count + {2'b00, read_pending};
  wire read_go = !plan_flush && !plan_we && (claimed < 3'd4);
  wire push = read_pending && !plan_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr <= {ADDR_W{1'b0}};
      read_pending <= 1'b0;
      read_first <= 1'b0;
      read_last <= 1'b0;
      queue_count <= 3'd0;
      queue_head <= 2'd0;
      queue_tail <= 2'd0;
    end else if (plan_flush) begin
      read_addr <= {ADDR_W{1'b0}};
      read_pending <= 1'b0;
      queue_count <= 3'd0;
      queue_head <= 2'd0;
      queue_tail <= 2'd0;
    end else begin
      read_pending <= read_go;
      if (read_go) begin
        read_first <= (read_addr == {ADDR_W{1'b0}});
        read_last  <= (read_addr == LAST_ENTRY);
        read_addr  <= (read_addr == LAST_ENTRY) ? {ADDR_W{1'b0}} : read_addr + 1'b1;
      end
      if (push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (plan_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + {2'b00, push} - {2'b00, plan_pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_data[queue_tail]  <= ram_rdata;
      queue_first[queue_tail] <= read_first;
      queue_last[queue_tail]  <= read_last;
    end
  end

  mfb_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (ENTRIES),
      .ADDR_W(ADDR_W)
  ) u_table (
      .clk      (clk),
      .ram_en   (plan_we || read_go),
      .ram_we   (plan_we),
      .ram_addr (plan_we ? plan_waddr : read_addr),
      .ram_wdata(plan_wdata),
      .ram_rdata(ram_rdata)
  );

  assign plan_valid = (queue_count != 3'd0);
  assign plan_valid_next = !plan_flush && (queue_count + {2'b00, push} - {2'b00, plan_pop} != 3'd0);
  assign plan_data = queue_data[queue_head];
  assign plan_first = queue_first[queue_head];
  assign plan_last = queue_last[queue_head];

endmodule
