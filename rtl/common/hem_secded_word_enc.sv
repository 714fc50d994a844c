// SECDED check bits of a word cut into granules.
module hem_secded_word_enc
  import hem_pkg::*;
#(
    parameter int unsigned WIDTH = 256
) (
    input  logic [                     WIDTH-1:0] data_i,
    output logic [secded_word_check_w(WIDTH)-1:0] check_o
);

  localparam int unsigned GRANULES = secded_granules(WIDTH);
  localparam int unsigned FULL_CHECK_W = secded_check_w(SECDED_GRANULE_W);

  for (genvar g = 0; g < GRANULES; g++) begin : g_granule
    localparam int unsigned GRANULE_W = secded_granule_w(WIDTH, g);
    localparam int unsigned CHECK_W = secded_check_w(GRANULE_W);

    hem_secded_enc #(
        .DATA_W(GRANULE_W)
    ) u_enc (
        .data_i (data_i[g*SECDED_GRANULE_W+:GRANULE_W]),
        .check_o(check_o[g*FULL_CHECK_W+:CHECK_W])
    );
  end

endmodule
