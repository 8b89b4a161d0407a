// Candidate FIFO of 64 event bundles in front of the cluster table
module mfb_clus_fifo (
    clk,
    rst_n,
    fifo_in_valid,
    fifo_in_data,
    fifo_out_valid,
    fifo_out_ready,
    fifo_out_data,
    fifo_free,
    fifo_empty,
    fifo_empty_next
);

  `include "mfb_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire fifo_in_valid;
  input wire [MFB_EV_W-1:0] fifo_in_data;
  output wire fifo_out_valid;
  input wire fifo_out_ready;
  output wire [MFB_EV_W-1:0] fifo_out_data;
  output reg [6:0] fifo_free;
  output reg fifo_empty;
  output wire fifo_empty_next;

  localparam DEPTH = 64;
  localparam ADDR_W = 6;
  localparam COUNT_W = ADDR_W + 1;
  localparam MAIN_W = MFB_EV_SAT_BIT;

  // RAM part
  reg [ADDR_W-1:0] write_addr;
  reg [ADDR_W-1:0] read_addr;
  reg [COUNT_W-1:0] ram_count;
  reg read_pending;
  wire [MFB_EV_W-1:0] ram_rdata;

  // Two output registers hide the RAM's read latency at one bundle per clock
  reg [1:0] out_count;
  reg [MFB_EV_W-1:0] out_head;
  reg [MFB_EV_W-1:0] out_next;

  wire pop = fifo_out_valid && fifo_out_ready;
  wire [2:0] out_claimed = {1'b0, out_count} + {2'b00, read_pending} - {2'b00, pop};
  wire read_issue = (ram_count != 0) && (out_claimed < 3'd2);

  assign fifo_out_valid = (out_count != 2'd0);
  assign fifo_out_data  = out_head;

  // Free count and empty flag are flops that follow the transfers, so both ports leave a register
  wire [6:0] free_next = fifo_free - {6'd0, fifo_in_valid} + {6'd0, pop};
  assign fifo_empty_next = (free_next == DEPTH[6:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_free  <= DEPTH[6:0];
      fifo_empty <= 1'b1;
    end else begin
      fifo_free  <= free_next;
      fifo_empty <= fifo_empty_next;
    end
  end

  mfb_ram_1r1w #(
      .WIDTH (MAIN_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk      (clk),
      .ram_we   (fifo_in_valid),
      .ram_waddr(write_addr),
      .ram_wdata(fifo_in_data[MAIN_W-1:0]),
      .ram_re   (read_issue),
      .ram_raddr(read_addr),
      .ram_rdata(ram_rdata[MAIN_W-1:0])
  );

  // The saturation flag, the bundle's top bit, is kept in flops of its own, because the other
  // 192 bits fill exactly three register file macros
  mfb_ram_1r1w #(
      .WIDTH (MFB_EV_W - MAIN_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram_sat (
      .clk      (clk),
      .ram_we   (fifo_in_valid),
      .ram_waddr(write_addr),
      .ram_wdata(fifo_in_data[MFB_EV_W-1:MAIN_W]),
      .ram_re   (read_issue),
      .ram_raddr(read_addr),
      .ram_rdata(ram_rdata[MFB_EV_W-1:MAIN_W])
  );

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= {ADDR_W{1'b0}};
      read_addr <= {ADDR_W{1'b0}};
      ram_count <= {COUNT_W{1'b0}};
      read_pending <= 1'b0;
      out_count <= 2'd0;
    end else begin
      if (fifo_in_valid) begin
        write_addr <= write_addr + 1'b1;
      end
      if (read_issue) begin
        read_addr <= read_addr + 1'b1;
      end
      ram_count <= ram_count + {{(COUNT_W - 1) {1'b0}}, fifo_in_valid} -
          {{(COUNT_W - 1) {1'b0}}, read_issue};
      read_pending <= read_issue;
      out_count <= out_count + {1'b0, read_pending} - {1'b0, pop};
    end
  end

  // Output registers
  always @(posedge clk) begin
    if (pop) begin
      if (out_count == 2'd2) begin
        out_head <= out_next;
      end else begin
        out_head <= ram_rdata;
      end
      if (read_pending) begin
        out_next <= ram_rdata;
      end
    end else if (read_pending) begin
      if (out_count == 2'd0) begin
        out_head <= ram_rdata;
      end else begin
        out_next <= ram_rdata;
      end
    end
  end

endmodule
