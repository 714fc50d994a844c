// One-read one-write synchronous RAM wrapper, flops when small and fakeregfile tiles when large.
module hem_ram_1r1w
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
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  // MACRO CHOICE
  // Read data is defined only in the cycle after a read. A read of the word
  // written in the same cycle returns undefined data, so callers bypass it.
  localparam int unsigned KIND = ram_pick_kind(RAM_FIRST_RF, RAM_LAST_RF, WIDTH, DEPTH);

  // STORAGE
  if (KIND == RAM_KIND_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write addresses past DEPTH are clamped to word 0, which keeps the index
    // in range. The assertions flag such an access.
    logic [ADDR_W-1:0] wr_index;

    assign wr_index = (32'(wr_addr_i) < DEPTH) ? wr_addr_i : '0;

    always_ff @(posedge clk) begin
      if (wr_en_i) begin
        mem[wr_index] <= wr_data_i;
      end
    end

    // A read past DEPTH returns word 0, and the assertions flag it.
    logic [ADDR_W-1:0] rd_index;
    logic [ WIDTH-1:0] read_word;

    assign rd_index  = (32'(rd_addr_i) < DEPTH) ? rd_addr_i : '0;
    assign read_word = mem[rd_index];

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_o <= read_word;
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO_D = ram_macro_depth(KIND);
    localparam int unsigned MACRO_W = ram_macro_width(KIND);
    localparam int unsigned MACRO_A = $clog2(MACRO_D);
    localparam int unsigned ROWS = ram_ceil_div(DEPTH, MACRO_D);
    localparam int unsigned COLS = ram_ceil_div(WIDTH, MACRO_W);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_W;

    logic [MACRO_A-1:0]            macro_rd_addr;
    logic [MACRO_A-1:0]            macro_wr_addr;
    logic [  ROW_W-1:0]            wr_row;
    logic [   ROWS-1:0]            rd_row_hit;
    logic [  PAD_W-1:0]            wr_data_pad;
    logic [   ROWS-1:0][PAD_W-1:0] row_data;

    assign macro_rd_addr = MACRO_A'(rd_addr_i);
    assign macro_wr_addr = MACRO_A'(wr_addr_i);
    assign wr_data_pad   = PAD_W'(wr_data_i);

    if (ROWS > 1) begin : g_row
      assign wr_row = wr_addr_i[ADDR_W-1:MACRO_A];
    end else begin : g_one_row
      assign wr_row = '0;
    end

    hem_ram_rows #(
        .WIDTH  (WIDTH),
        .ADDR_W (ADDR_W),
        .MACRO_A(MACRO_A),
        .ROWS   (ROWS),
        .COLS   (COLS),
        .PAD_W  (PAD_W)
    ) u_rows (
        .clk         (clk),
        .rd_en_i     (rd_en_i),
        .rd_addr_i   (rd_addr_i),
        .rd_row_hit_o(rd_row_hit),
        .row_data_i  (row_data),
        .rd_data_o   (rd_data_o)
    );

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_ren;
      logic row_wen;

      assign row_ren = rd_en_i && rd_row_hit[r];
      assign row_wen = wr_en_i && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = wr_data_pad[c*MACRO_W+:MACRO_W];
        assign row_data[r][c*MACRO_W+:MACRO_W] = tile_rdata;

        if (KIND == RAM_KIND_RF_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata),
              .wen_in   (row_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (KIND == RAM_KIND_RF_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata),
              .wen_in   (row_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_rd_addr),
              .rdata_out(tile_rdata),
              .wen_in   (row_wen),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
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
    else $error("hem_ram_1r1w needs a nonzero size");
  end

  assert property (@(posedge clk) disable iff (!rst_n) rd_en_i |-> !$isunknown(
      rd_addr_i
  ) && 32'(rd_addr_i) < DEPTH)
  else $error("hem_ram_1r1w: read address %0d outside depth %0d", rd_addr_i, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) wr_en_i |-> !$isunknown(
      wr_addr_i
  ) && 32'(wr_addr_i) < DEPTH)
  else $error("hem_ram_1r1w: write address %0d outside depth %0d", wr_addr_i, DEPTH);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
