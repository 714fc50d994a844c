// Reduced-size build of the engine as a lint top.
module hem_top_reduced;

  hem_top #(
      .CFG(hem_pkg::HEM_CFG_REDUCED)
  ) u_top ();

endmodule
