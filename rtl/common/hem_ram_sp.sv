// Single-port synchronous RAM wrapper, flops when small and fakeram tiles when large.
module hem_ram_sp
  import hem_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    // Only qualifies the assertions. An instance that leaves it open has its
    // checks on from the first clock edge.
    input  logic              rst_n = 1'b1,
    input  logic              en_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // MACRO CHOICE
  // Read data is defined only in the cycle after a read. A write leaves
  // rdata_o undefined, and the flop array holds the last read word there.
  localparam int unsigned KIND = ram_pick_kind(RAM_FIRST_SP, RAM_LAST_SP, WIDTH, DEPTH);

  // STORAGE
  if (KIND == RAM_KIND_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Addresses past DEPTH are clamped to word 0, which keeps the index in
    // range. The assertions flag such an access.
    logic [ADDR_W-1:0] index;

    assign index = (32'(addr_i) < DEPTH) ? addr_i : '0;

    always_ff @(posedge clk) begin
      if (en_i && write_i) begin
        mem[index] <= wdata_i;
      end
    end

    logic [WIDTH-1:0] read_word;

    assign read_word = mem[index];

    always_ff @(posedge clk) begin
      if (en_i && !write_i) begin
        rdata_o <= read_word;
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO_D = ram_macro_depth(KIND);
    localparam int unsigned MACRO_W = ram_macro_width(KIND);
    localparam int unsigned MACRO_A = $clog2(MACRO_D);
    localparam int unsigned ROWS = ram_ceil_div(DEPTH, MACRO_D);
    localparam int unsigned COLS = ram_ceil_div(WIDTH, MACRO_W);
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [MACRO_A-1:0]            macro_addr;
    logic [   ROWS-1:0]            row_hit;
    logic [  PAD_W-1:0]            wdata_pad;
    logic [   ROWS-1:0][PAD_W-1:0] row_data;

    assign macro_addr = MACRO_A'(addr_i);
    assign wdata_pad  = PAD_W'(wdata_i);

    // A write uses the same row decode as a read of its address.
    hem_ram_rows #(
        .WIDTH  (WIDTH),
        .ADDR_W (ADDR_W),
        .MACRO_A(MACRO_A),
        .ROWS   (ROWS),
        .COLS   (COLS),
        .PAD_W  (PAD_W)
    ) u_rows (
        .clk         (clk),
        .rd_en_i     (en_i && !write_i),
        .rd_addr_i   (addr_i),
        .rd_row_hit_o(row_hit),
        .row_data_i  (row_data),
        .rd_data_o   (rdata_o)
    );

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_ce;
      logic row_we;

      assign row_ce = en_i && row_hit[r];
      assign row_we = row_ce && write_i;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MACRO_W+:MACRO_W];
        assign row_data[r][c*MACRO_W+:MACRO_W] = tile_rdata;

        if (KIND == RAM_KIND_SP_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == RAM_KIND_SP_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == RAM_KIND_SP_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == RAM_KIND_SP_256X34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end
  end

  // Synthesis drops the assertions, which are the only readers of the reset.
  logic unused_reset;
  assign unused_reset = rst_n;

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH > 0 && DEPTH > 0)
    else $error("hem_ram_sp needs a nonzero size");
  end

  assert property (@(posedge clk) disable iff (!rst_n) en_i |-> !$isunknown(write_i))
  else $error("hem_ram_sp: unknown write enable");

  assert property (@(posedge clk) disable iff (!rst_n) en_i |-> !$isunknown(
      addr_i
  ) && 32'(addr_i) < DEPTH)
  else $error("hem_ram_sp: address %0d outside depth %0d", addr_i, DEPTH);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
