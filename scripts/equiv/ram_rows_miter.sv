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

  always_comb begin
    assert (old_row_hit == new_row_hit);
  end

  // One assertion per data bit keeps each proof to the cone of one column.
  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    always_comb begin
      if (read_seen_q) begin
        assert (old_data[b] == new_data[b]);
      end
    end
  end

endmodule
