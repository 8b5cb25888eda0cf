// Turn each $equiv cell of a yosys equivalence module into an assertion, so that the base case
// of a proof can be checked with sat from a state that the gold and gate designs share
(* techmap_celltype = "$equiv" *)
module _equiv_assert (A, B, Y);
  input A, B;
  output Y;
  assign Y = A;
  \$assert _TECHMAP_REPLACE_ (.A(A == B), .EN(1'b1));
endmodule
