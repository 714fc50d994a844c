// Single-port synchronous RAM wrapper, flops when small and fakeram tiles when large.
module hem_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // MACRO CHOICE
  // Read data is defined only in the cycle after a read. A write leaves
  // rdata_o undefined, and the flop array holds the last read word there.
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned NUM_KINDS = 5;

  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_64X256 = 2;
  localparam int unsigned KIND_2048X39 = 3;
  localparam int unsigned KIND_256X34 = 4;
  localparam int unsigned KIND_128X64 = 5;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 64;
      KIND_2048X39: return 2048;
      KIND_256X34:  return 256;
      KIND_128X64:  return 128;
      default:      return DEPTH;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_64X256:  return 256;
      KIND_2048X39: return 39;
      KIND_256X34:  return 34;
      KIND_128X64:  return 64;
      default:      return WIDTH;
    endcase
  endfunction

  // Macro area in 0.001 um^2 from the platform's Liberty files.
  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_256X256: return 64'd2751883;
      KIND_64X256:  return 64'd1517411;
      KIND_2048X39: return 64'd3353857;
      KIND_256X34:  return 64'd365484;
      KIND_128X64:  return 64'd343985;
      default:      return 64'd0;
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
    best = KIND_256X256;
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
    logic [ADDR_W-1:0] index;

    assign index = (32'(addr_i) < DEPTH) ? addr_i : '0;

    always_ff @(posedge clk) begin
      if (en_i && write_i) begin
        mem[index] <= wdata_i;
      end
    end

    // Word select written out over the real depth, so a depth that is not a
    // power of two leaves no index past the array.
    logic [WIDTH-1:0] read_word;

    always_comb begin
      read_word = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (addr_i == ADDR_W'(i)) begin
          read_word = mem[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en_i && !write_i) begin
        rdata_o <= read_word;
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

    logic [ MACRO_A-1:0]            macro_addr;
    logic [   ROW_W-1:0]            row;
    logic [   ROW_W-1:0]            read_row_q;
    logic [   PAD_W-1:0]            wdata_pad;
    logic [ROW_SPAN-1:0][PAD_W-1:0] row_data;

    assign macro_addr = MACRO_A'(addr_i);
    assign wdata_pad  = PAD_W'(wdata_i);

    if (ROWS > 1) begin : g_row
      assign row = addr_i[ADDR_W-1:MACRO_A];
    end else begin : g_one_row
      assign row = '0;
    end

    // Row select follows reads only, so it matches the macro outputs.
    always_ff @(posedge clk) begin
      if (en_i && !write_i) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row_tiles
      logic row_ce;
      logic row_we;

      assign row_ce = en_i && (row == ROW_W'(r));
      assign row_we = row_ce && write_i;

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[c*MACRO_W+:MACRO_W];
        assign row_data[r][c*MACRO_W+:MACRO_W] = tile_rdata;

        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (row_we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X34) begin : g_256x34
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

    // Rows past the last tile read as zero, so the mux has no undefined input.
    for (genvar r = ROWS; r < ROW_SPAN; r++) begin : g_spare_row
      assign row_data[r] = '0;
    end

    // READ MUX
    // Padding columns of the last macro are never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] read_word;
    /* verilator lint_on UNUSEDSIGNAL */

    assign read_word = row_data[read_row_q];
    assign rdata_o   = read_word[WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH > 0 && DEPTH > 0)
    else $error("hem_ram_sp needs a nonzero size");
  end

  assert property (@(posedge clk) en_i |-> !$isunknown(write_i))
  else $error("hem_ram_sp: unknown write enable");

  assert property (@(posedge clk) en_i |-> !$isunknown(addr_i) && 32'(addr_i) < DEPTH)
  else $error("hem_ram_sp: address %0d outside depth %0d", addr_i, DEPTH);
`endif

endmodule
