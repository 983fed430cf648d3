// $equiv cells of the joined design: the gold value, or X where the copies differ
(* techmap_celltype = "$equiv" *)
module equiv_to_x (
    input  wire A,
    input  wire B,
    output wire Y
);

    assign Y = (A == B) ? A : 1'bx;

endmodule
