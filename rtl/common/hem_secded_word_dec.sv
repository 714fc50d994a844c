// SECDED check and correction of a word cut into granules.
module hem_secded_word_dec
  import hem_pkg::*;
#(
    parameter int unsigned WIDTH = 256
) (
    input logic [WIDTH-1:0] data_i,
    input logic [secded_word_check_w(WIDTH)-1:0] check_i,
    output logic [WIDTH-1:0] data_o,
    output hem_ecc_e ecc_o,
    output logic [SECDED_GRANULE_IDX_W-1:0] granule_o,  // first granule with the worst outcome
    output logic [SECDED_SYND_W-1:0] syndrome_o  // of that granule
);

  localparam int unsigned GRANULES = secded_granules(WIDTH);
  localparam int unsigned FULL_CHECK_W = secded_check_w(SECDED_GRANULE_W);

  hem_ecc_e [GRANULES-1:0]                    granule_ecc;
  logic     [GRANULES-1:0][SECDED_SYND_W-1:0] granule_syndrome;
  logic     [GRANULES-1:0]                    corrected;
  logic     [GRANULES-1:0]                    uncorrectable;

  // GRANULES
  for (genvar g = 0; g < GRANULES; g++) begin : g_granule
    localparam int unsigned GRANULE_W = secded_granule_w(WIDTH, g);
    localparam int unsigned CHECK_W = secded_check_w(GRANULE_W);

    logic [CHECK_W-1:0] syndrome;

    hem_secded_dec #(
        .DATA_W(GRANULE_W)
    ) u_dec (
        .data_i    (data_i[g*SECDED_GRANULE_W+:GRANULE_W]),
        .check_i   (check_i[g*FULL_CHECK_W+:CHECK_W]),
        .data_o    (data_o[g*SECDED_GRANULE_W+:GRANULE_W]),
        .ecc_o     (granule_ecc[g]),
        .syndrome_o(syndrome)
    );

    assign granule_syndrome[g] = secded_log_syndrome(SECDED_SYND_W'(syndrome), CHECK_W);
    assign corrected[g] = granule_ecc[g] == ECC_CORRECTED;
    assign uncorrectable[g] = granule_ecc[g] == ECC_UNCORRECTABLE;
  end

  // WORD OUTCOME
  always_comb begin
    if (|uncorrectable) begin
      ecc_o = ECC_UNCORRECTABLE;
    end else if (|corrected) begin
      ecc_o = ECC_CORRECTED;
    end else begin
      ecc_o = ECC_CLEAN;
    end
  end

  // REPORTED GRANULE
  logic [GRANULES-1:0] report;

  assign report = (|uncorrectable) ? uncorrectable : corrected;

  always_comb begin
    granule_o  = '0;
    syndrome_o = '0;
    for (int g = int'(GRANULES) - 1; g >= 0; g--) begin
      if (report[g]) begin
        granule_o  = SECDED_GRANULE_IDX_W'(g);
        syndrome_o = granule_syndrome[g];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (GRANULES <= 2 ** SECDED_GRANULE_IDX_W)
    else $error("hem_secded_word_dec: %0d granules do not fit the log", GRANULES);
  end
`endif

endmodule
