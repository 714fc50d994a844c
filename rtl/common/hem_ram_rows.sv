// Row select and read mux of a RAM wrapper tiled from macros.
module hem_ram_rows
  import hem_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned MACRO_A = 8,  // address bits inside one macro
    parameter int unsigned ROWS = 1,
    parameter int unsigned COLS = 1,  // columns of macros
    parameter int unsigned PAD_W = 32,  // columns of macros times the macro width
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                         clk,
    input  logic                         rd_en_i,
    input  logic [ADDR_W-1:0]            rd_addr_i,
    output logic [  ROWS-1:0]            rd_row_hit_o,
    input  logic [  ROWS-1:0][PAD_W-1:0] row_data_i,
    output logic [ WIDTH-1:0]            rd_data_o
);

  // ROW DECODE
  localparam int unsigned COPIES = ram_select_copies(ROWS, COLS);
  localparam int unsigned SPAN = PAD_W / COPIES;  // read bits behind one select copy

  logic [ ROW_W-1:0]           rd_row;
  logic [  ROWS-1:0]           rd_row_q;  // one-hot
  logic [COPIES-1:0][ROWS-1:0] row_select;

  if (ROWS > 1) begin : g_row
    assign rd_row = rd_addr_i[ADDR_W-1:MACRO_A];
  end else begin : g_one_row
    assign rd_row = '0;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row_hit
    assign rd_row_hit_o[r] = rd_row == ROW_W'(r);
  end

  // Row select follows reads only, so it matches the macro outputs.
  always_ff @(posedge clk) begin
    if (rd_en_i) begin
      rd_row_q <= rd_row_hit_o;
    end
  end

  assign row_select[0] = rd_row_q;

  // SELECT COPIES
  // The first macro column reads through rd_row_q and every further column
  // through a copy of its own. Synthesis would join the equal copies
  // without the keep attribute.
  if (COPIES > 1) begin : g_copies
    (* keep *) logic [COPIES-1:1][ROWS-1:0] rd_row_copy_q;

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        for (int unsigned c = 1; c < COPIES; c++) begin
          rd_row_copy_q[c] <= rd_row_hit_o;
        end
      end
    end

    assign row_select[COPIES-1:1] = rd_row_copy_q;
  end

  // READ MUX
  // An AND-OR over a one-hot row select, which keeps the select flops at
  // the start of the tree. Padding columns of the last macro are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PAD_W-1:0] read_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    read_word = '0;
    for (int unsigned c = 0; c < COPIES; c++) begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        read_word[c*SPAN+:SPAN] = read_word[c*SPAN+:SPAN]
            | (row_data_i[r][c*SPAN+:SPAN] & {SPAN{row_select[c][r]}});
      end
    end
  end

  assign rd_data_o = read_word[WIDTH-1:0];

  // The word address inside a macro goes to the macros, not through here.
  logic unused_addr;
  assign unused_addr = ^rd_addr_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PAD_W >= WIDTH)
    else $error("hem_ram_rows: %0d columns do not hold %0d bits", PAD_W, WIDTH);
    assert (ROWS == 1 || ADDR_W >= MACRO_A)
    else $error("hem_ram_rows: %0d rows need more than %0d address bits", ROWS, ADDR_W);
    assert (PAD_W % COLS == 0)
    else $error("hem_ram_rows: %0d columns do not split %0d bits", COLS, PAD_W);
  end
`endif

endmodule
