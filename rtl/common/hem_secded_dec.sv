// SECDED check and single-bit correction of one granule.
module hem_secded_dec
  import hem_pkg::*;
#(
    parameter int unsigned DATA_W = 128
) (
    input  logic     [                DATA_W-1:0] data_i,
    input  logic     [secded_check_w(DATA_W)-1:0] check_i,
    output logic     [                DATA_W-1:0] data_o,
    output hem_ecc_e                              ecc_o,
    output logic     [secded_check_w(DATA_W)-1:0] syndrome_o
);

  localparam int unsigned CHECK_W = secded_check_w(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned CODE_POSITIONS = DATA_W + HAMMING_W;

  logic [SECDED_GRANULE_W-1:0] data_wide;
  logic [HAMMING_W-1:0] position;  // code position of a single flip
  logic parity_error;
  logic single;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODE_POSITIONS:0] flip;  // one-hot over code positions
  /* verilator lint_on UNUSEDSIGNAL */

  assign data_wide = SECDED_GRANULE_W'(data_i);

  // SYNDROME
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_syndrome
    localparam logic [SECDED_GRANULE_W-1:0] MASK = secded_mask(DATA_W, k);
    assign position[k] = ^(data_wide & MASK) ^ check_i[k];
  end

  assign parity_error = ^{data_i, check_i};
  assign syndrome_o = {parity_error, position};

  // CORRECTION
  // An odd flip count that points past the last code position can only be
  // three or more flips, so it is reported as uncorrectable.
  assign single = parity_error && (32'(position) <= CODE_POSITIONS);

  // The flip is decoded once over the code positions. Data bits fill the
  // positions between two powers of two in order, so each such run is
  // corrected as one slice rather than bit by bit.
  assign flip = single ? (CODE_POSITIONS + 1)'(1) << position : '0;

  for (genvar k = 1; k < HAMMING_W; k++) begin : g_correct
    localparam int unsigned FIRST = (1 << k) - k - 1;  // data bit at position 2^k + 1
    localparam int unsigned RUN = ((1 << k) - 1 < DATA_W - FIRST) ? (1 << k) - 1 : DATA_W - FIRST;

    assign data_o[FIRST+:RUN] = data_i[FIRST+:RUN] ^ flip[(1<<k)+1+:RUN];
  end

  // OUTCOME
  always_comb begin
    if (syndrome_o == '0) begin
      ecc_o = ECC_CLEAN;
    end else if (single) begin
      ecc_o = ECC_CORRECTED;
    end else begin
      ecc_o = ECC_UNCORRECTABLE;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DATA_W >= 1 && DATA_W <= SECDED_GRANULE_W)
    else $error("hem_secded_dec: granule of %0d bits", DATA_W);
  end
`endif

endmodule
