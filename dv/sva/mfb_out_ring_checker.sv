// Ring fill of the ring writer, the property that the ring proof covers
module mfb_out_ring_checker (
    clk,
    rst_n,
    regs_ring_size,
    regs_ring_tail,
    out_ring_head
);

  input logic clk;
  input logic rst_n;
  input logic [20:0] regs_ring_size;
  input logic [20:0] regs_ring_tail;
  input logic [20:0] out_ring_head;

  localparam int INDEX_W = 20;

  // Inputs may toggle at random before the first reset
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  // Fill with a lap when the wrap bits differ. A head behind the tail wraps the unsigned sum
  // far past the size, so one compare catches both faults.
  logic [21:0] ring_lap;
  logic [21:0] ring_fill;

  assign ring_lap = (out_ring_head[INDEX_W] != regs_ring_tail[INDEX_W]) ? {1'b0, regs_ring_size} : 22'd0;
  assign ring_fill = ring_lap + {2'b00, out_ring_head[INDEX_W-1:0]} -
      {2'b00, regs_ring_tail[INDEX_W-1:0]};

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   regs_ring_size != 21'd0 |-> ring_fill <= {1'b0, regs_ring_size})
  else
    $error(
        "ring fill %0d exceeds the size %0d (head 0x%h, tail 0x%h)",
        ring_fill,
        regs_ring_size,
        out_ring_head,
        regs_ring_tail
    );

endmodule
