// One-read one-write synchronous RAM wrapper, flops when small and fakeregfile tiles when large.
module hem_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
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
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned NUM_KINDS = 3;

  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_128X64 = 1;
  localparam int unsigned KIND_64X64 = 2;
  localparam int unsigned KIND_32X46 = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_128X64: return 128;
      KIND_64X64:  return 64;
      KIND_32X46:  return 32;
      default:     return DEPTH;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_128X64: return 64;
      KIND_64X64:  return 64;
      KIND_32X46:  return 46;
      default:     return WIDTH;
    endcase
  endfunction

  // Macro area in 0.001 um^2 from the platform's Liberty files.
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_128X64: return 64'd275188;
      KIND_64X64:  return 64'd229324;
      KIND_32X46:  return 64'd82413;
      default:     return 64'd0;
    endcase
  endfunction

  typedef longint unsigned cost_t;

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Each macro is charged 200 um^2 on top of its area for halo, routing and
  // the read mux, so a few large tiles win over many small ones.
  function automatic int unsigned pick_kind();
    cost_t       best_cost;
    cost_t       cost;
    int unsigned best;
    if (WIDTH * DEPTH <= FLOP_BITS) return KIND_FLOPS;
    best = KIND_128X64;
    best_cost = '1;
    for (int unsigned kind = 1; kind <= NUM_KINDS; kind++) begin
      cost = cost_t'(ceil_div(DEPTH, macro_depth(kind)) * ceil_div(WIDTH, macro_width(kind))) *
          (macro_area(kind) + 64'd200000);
      if (cost < best_cost) begin
        best_cost = cost;
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind();

  // STORAGE
  if (KIND == KIND_FLOPS) begin : g_flops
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

    // Word select written out over the real depth, so a depth that is not a
    // power of two leaves no index past the array.
    logic [WIDTH-1:0] read_word;

    always_comb begin
      read_word = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (rd_addr_i == ADDR_W'(i)) begin
          read_word = mem[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_data_o <= read_word;
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO_D = macro_depth(KIND);
    localparam int unsigned MACRO_W = macro_width(KIND);
    localparam int unsigned MACRO_A = $clog2(MACRO_D);
    localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_D);
    localparam int unsigned COLS = ceil_div(WIDTH, MACRO_W);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_W;
    localparam int unsigned ROW_SPAN = 2 ** ROW_W;

    logic [ MACRO_A-1:0]            macro_rd_addr;
    logic [ MACRO_A-1:0]            macro_wr_addr;
    logic [   ROW_W-1:0]            rd_row;
    logic [   ROW_W-1:0]            wr_row;
    logic [   ROW_W-1:0]            rd_row_q;
    logic [   PAD_W-1:0]            wr_data_pad;
    logic [ROW_SPAN-1:0][PAD_W-1:0] row_data;

    assign macro_rd_addr = MACRO_A'(rd_addr_i);
    assign macro_wr_addr = MACRO_A'(wr_addr_i);
    assign wr_data_pad   = PAD_W'(wr_data_i);

    if (ROWS > 1) begin : g_row
      assign rd_row = rd_addr_i[ADDR_W-1:MACRO_A];
      assign wr_row = wr_addr_i[ADDR_W-1:MACRO_A];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_ren;
      logic row_wen;

      assign row_ren = rd_en_i && (rd_row == ROW_W'(r));
      assign row_wen = wr_en_i && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = wr_data_pad[c*MACRO_W+:MACRO_W];
        assign row_data[r][c*MACRO_W+:MACRO_W] = tile_rdata;

        if (KIND == KIND_128X64) begin : g_128x64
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
        end else if (KIND == KIND_64X64) begin : g_64x64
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

    // Rows past the last tile read as zero, so the mux has no undefined input.
    for (genvar r = ROWS; r < ROW_SPAN; r++) begin : g_spare_row
      assign row_data[r] = '0;
    end

    // READ MUX
    // Padding columns of the last macro are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign read_word = row_data[rd_row_q];
    assign rd_data_o = read_word[WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH > 0 && DEPTH > 0)
    else $error("hem_ram_1r1w needs a nonzero size");
  end

  assert property (@(posedge clk) rd_en_i |-> !$isunknown(rd_addr_i) && 32'(rd_addr_i) < DEPTH)
  else $error("hem_ram_1r1w: read address %0d outside depth %0d", rd_addr_i, DEPTH);

  assert property (@(posedge clk) wr_en_i |-> !$isunknown(wr_addr_i) && 32'(wr_addr_i) < DEPTH)
  else $error("hem_ram_1r1w: write address %0d outside depth %0d", wr_addr_i, DEPTH);
`endif

endmodule
