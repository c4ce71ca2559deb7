// Register next values for equivalence proofs

(* techmap_celltype = "$dff" *)
module evb_proof_dff (CLK, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  assign Q = D;
endmodule

(* techmap_celltype = "$adff" *)
module evb_proof_adff (CLK, ARST, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ARST_POLARITY = 1;
  parameter [WIDTH-1:0] ARST_VALUE = 0;
  input CLK, ARST;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;
  assign Q = (ARST == ARST_POLARITY) ? ARST_VALUE : D;
endmodule

(* techmap_celltype = "$aldff" *)
module evb_proof_aldff (CLK, ALOAD, AD, D, Q);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1;
  parameter ALOAD_POLARITY = 1;
  input CLK, ALOAD;
  input [WIDTH-1:0] AD, D;
  output [WIDTH-1:0] Q;
  assign Q = (ALOAD == ALOAD_POLARITY) ? AD : D;
endmodule
