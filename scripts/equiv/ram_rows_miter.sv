// Old and new row select of the RAM wrapper side by side.
module miter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned MACRO_A = 8,
    parameter int unsigned ROWS = 1,
    parameter int unsigned PAD_W = 32
) (
    input logic                         clk,
    input logic                         rd_en_i,
    input logic [ADDR_W-1:0]            rd_addr_i,
    input logic [  ROWS-1:0][PAD_W-1:0] row_data_i
);

  logic [ ROWS-1:0] old_row_hit;
  logic [WIDTH-1:0] old_data;
  logic [ ROWS-1:0] new_row_hit;
  logic [WIDTH-1:0] new_data;

  hem_ram_rows_old #(
      .WIDTH  (WIDTH),
      .ADDR_W (ADDR_W),
      .MACRO_A(MACRO_A),
      .ROWS   (ROWS),
      .PAD_W  (PAD_W)
  ) u_old (
      .clk         (clk),
      .rd_en_i     (rd_en_i),
      .rd_addr_i   (rd_addr_i),
      .rd_row_hit_o(old_row_hit),
      .row_data_i  (row_data_i),
      .rd_data_o   (old_data)
  );

  hem_ram_rows #(
      .WIDTH  (WIDTH),
      .ADDR_W (ADDR_W),
      .MACRO_A(MACRO_A),
      .ROWS   (ROWS),
      .PAD_W  (PAD_W)
  ) u_new (
      .clk         (clk),
      .rd_en_i     (rd_en_i),
      .rd_addr_i   (rd_addr_i),
      .rd_row_hit_o(new_row_hit),
      .row_data_i  (row_data_i),
      .rd_data_o   (new_data)
  );

  // FIRST READ
  // Neither version resets its row select, and the macros' read data is
  // undefined until their first read, so the outputs are compared from then.
  logic read_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      read_seen_q <= 1'b1;
    end
  end

  // The old version registers the row hits and the new one the row index.
  // Their relation is asserted too, so that k-induction closes at depth 1.
  always_comb begin
    assert (old_row_hit == new_row_hit);
    if (read_seen_q) begin
      for (int r = 0; r < int'(ROWS); r++) begin
        assert (u_old.rd_row_q[r] == (32'(u_new.rd_row_q) == r));
      end
      assert (old_data == new_data);
    end
  end

endmodule
