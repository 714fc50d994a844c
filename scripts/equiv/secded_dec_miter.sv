// Old and new SECDED decoder side by side.
module miter
  import hem_pkg::*;
#(
    parameter int unsigned DATA_W = 128
) (
    input logic [                DATA_W-1:0] data_i,
    input logic [secded_check_w(DATA_W)-1:0] check_i
);

  logic     [                DATA_W-1:0] old_data;
  hem_ecc_e                              old_ecc;
  logic     [secded_check_w(DATA_W)-1:0] old_syndrome;
  logic     [                DATA_W-1:0] new_data;
  hem_ecc_e                              new_ecc;
  logic     [secded_check_w(DATA_W)-1:0] new_syndrome;

  hem_secded_dec_old #(
      .DATA_W(DATA_W)
  ) u_old (
      .data_i    (data_i),
      .check_i   (check_i),
      .data_o    (old_data),
      .ecc_o     (old_ecc),
      .syndrome_o(old_syndrome)
  );

  hem_secded_dec #(
      .DATA_W(DATA_W)
  ) u_new (
      .data_i    (data_i),
      .check_i   (check_i),
      .data_o    (new_data),
      .ecc_o     (new_ecc),
      .syndrome_o(new_syndrome)
  );

  always_comb begin
    assert (old_data == new_data && old_ecc == new_ecc && old_syndrome == new_syndrome);
  end

endmodule
