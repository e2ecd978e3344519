// Flops freed from reset
(* techmap_celltype = "$_SDFF_PN0_" *)
module rbh_formal_free (
    input  wire C,
    input  wire R,
    input  wire D,
    output wire Q
);

  \$_DFF_P_ _TECHMAP_REPLACE_ (
      .C(C),
      .D(D),
      .Q(Q)
  );

endmodule
