// Reset hold of a planted register

(* techmap_celltype = "$aldff" *)
module rstfault_aldff_hold (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  // Hold Q in every clock of the load. AD is not read, because the planted
  // reset branch loads the register with its own value.
  wire load = ALOAD == ALOAD_POLARITY;

  \$dff #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  (load ? Q : D),
      .Q  (Q)
  );
endmodule
