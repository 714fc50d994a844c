// SECDED check bits of one granule.
module hem_secded_enc
  import hem_pkg::*;
#(
    parameter int unsigned DATA_W = 128
) (
    input  logic [                DATA_W-1:0] data_i,
    output logic [secded_check_w(DATA_W)-1:0] check_o
);

  localparam int unsigned CHECK_W = secded_check_w(DATA_W);
  localparam int unsigned HAMMING_W = CHECK_W - 1;

  logic [HAMMING_W-1:0] hamming;
  logic [SECDED_GRANULE_W-1:0] data_wide;

  assign data_wide = SECDED_GRANULE_W'(data_i);

  // HAMMING BITS
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_hamming
    localparam logic [SECDED_GRANULE_W-1:0] MASK = secded_mask(DATA_W, k);
    assign hamming[k] = ^(data_wide & MASK);
  end

  // OVERALL PARITY
  // Taken straight from the data bits whose code position has an even weight,
  // which equals the parity over data and Hamming bits. This keeps it one XOR
  // tree deep instead of two on the slot write path.
  function automatic logic [SECDED_GRANULE_W-1:0] parity_mask();
    logic [SECDED_GRANULE_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = !(^secded_data_pos(i));
    end
    return mask;
  endfunction

  localparam logic [SECDED_GRANULE_W-1:0] PARITY_MASK = parity_mask();

  assign check_o = {^(data_wide & PARITY_MASK), hamming};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DATA_W >= 1 && DATA_W <= SECDED_GRANULE_W)
    else $error("hem_secded_enc: granule of %0d bits", DATA_W);
  end
`endif

endmodule
