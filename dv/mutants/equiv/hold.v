// Formal map of a register whose reset branch loads its own value, as a register that holds in reset
(* techmap_celltype = "$aldff" *)
module hold_map (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 0;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;
  parameter _TECHMAP_CONNMAP_AD_ = 0;
  parameter _TECHMAP_CONNMAP_Q_ = 0;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  // Any other asynchronous load is left as it is
  wire _TECHMAP_FAIL_ = _TECHMAP_CONNMAP_AD_ != _TECHMAP_CONNMAP_Q_;

  \$dffe #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .EN_POLARITY(!ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN (ALOAD),
      .D  (D),
      .Q  (Q)
  );

endmodule
