// Node memory of one family and level, one replica.
module hem_level_mem
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter logic FAMILY = FAM_V4,
    parameter int unsigned STAGE = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 en_i,
    input  logic                                 write_i,
    // Pointer and node bits that this class does not store are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [               PTR_W-1:0] addr_i,
    input  hem_node_t                            node_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hem_node_t                            node_o,     // corrected
    output hem_ecc_e                             ecc_o,
    output logic      [SECDED_GRANULE_IDX_W-1:0] granule_o,
    output logic      [       SECDED_SYND_W-1:0] syndrome_o
);

  // WORD FORMAT
  // From bit 0 up: count, the entries as {addr, code, value, aux}, then the
  // child pointers. Leaves in the last stage store no children. The SECDED
  // check bits of the data granules are placed above DATA_W.
  localparam int unsigned ENTRIES = max_entries(CFG, FAMILY);
  localparam int unsigned CHILDREN = (STAGE == CFG.stages - 1) ? 0 : fanout(CFG, FAMILY);
  localparam int unsigned KEY_BITS = key_width(CFG, FAMILY);
  localparam int unsigned PTR_BITS = CFG.ptr_w;
  localparam int unsigned SLOT_W = KEY_BITS + CODE_W + 2 * VALUE_W;
  localparam int unsigned ENTRY_BASE = COUNT_W;
  localparam int unsigned CHILD_BASE = ENTRY_BASE + ENTRIES * SLOT_W;
  localparam int unsigned DATA_W = CHILD_BASE + CHILDREN * PTR_BITS;
  localparam int unsigned CHECK_W = secded_word_check_w(DATA_W);
  localparam int unsigned WORD_W = DATA_W + CHECK_W;
  localparam int unsigned DEPTH = depth(CFG, FAMILY, STAGE);
  localparam int unsigned RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [ DATA_W-1:0] write_data;
  logic [CHECK_W-1:0] write_check;
  logic [ WORD_W-1:0] wdata;
  logic [ WORD_W-1:0] rdata;
  logic [ DATA_W-1:0] read_data;

  // PACK
  always_comb begin
    write_data = '0;
    write_data[COUNT_W-1:0] = node_i.count;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      write_data[ENTRY_BASE+e*SLOT_W+:SLOT_W] = {
        node_i.entries[e].addr[KEY_BITS-1:0],
        node_i.entries[e].code,
        node_i.entries[e].value,
        node_i.entries[e].aux
      };
    end
    for (int c = 0; c < int'(CHILDREN); c++) begin
      write_data[CHILD_BASE+c*PTR_BITS+:PTR_BITS] = node_i.children[c][PTR_BITS-1:0];
    end
  end

  // ENCODE
  hem_secded_word_enc #(
      .WIDTH(DATA_W)
  ) u_encode (
      .data_i (write_data),
      .check_o(write_check)
  );

  assign wdata = {write_check, write_data};

  // STORAGE
  hem_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en_i   (en_i),
      .write_i(write_i),
      .addr_i (addr_i[RAM_ADDR_W-1:0]),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // CORRECT
  hem_secded_word_dec #(
      .WIDTH(DATA_W)
  ) u_decode (
      .data_i    (rdata[DATA_W-1:0]),
      .check_i   (rdata[WORD_W-1:DATA_W]),
      .data_o    (read_data),
      .ecc_o     (ecc_o),
      .granule_o (granule_o),
      .syndrome_o(syndrome_o)
  );

  // UNPACK
  always_comb begin
    node_o = '0;
    node_o.count = read_data[COUNT_W-1:0];
    for (int e = 0; e < int'(ENTRIES); e++) begin
      {
        node_o.entries[e].addr[KEY_BITS-1:0],
        node_o.entries[e].code,
        node_o.entries[e].value,
        node_o.entries[e].aux
      } = read_data[ENTRY_BASE+e*SLOT_W+:SLOT_W];
    end
    for (int c = 0; c < int'(CHILDREN); c++) begin
      node_o.children[c][PTR_BITS-1:0] = read_data[CHILD_BASE+c*PTR_BITS+:PTR_BITS];
    end
  end


  // The reset only qualifies the assertions.
`ifdef SYNTHESIS
  logic unused_reset;
  assign unused_reset = rst_n;
`endif

  // TESTBENCH VIEW
  // A copy of every written node, read by the testbench's structural checks
  // through the hierarchy. Macro tiles are not read back.
`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */
  hem_node_t mirror[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (en_i && write_i) begin
      mirror[addr_i[RAM_ADDR_W-1:0]] <= node_i;
    end
  end
`endif

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (has_memory(CFG, FAMILY, STAGE) && DEPTH > 0)
    else $error("hem_level_mem: no memory for family %0d stage %0d", FAMILY, STAGE);

    assert (RAM_ADDR_W <= PTR_BITS && PTR_BITS <= PTR_W)
    else $error("hem_level_mem: %0d words need more than %0d pointer bits", DEPTH, PTR_BITS);
  end

  if (ENTRIES < MAX_ENTRIES) begin : g_count_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     en_i && write_i |-> node_i.count <= COUNT_W'(ENTRIES))
    else $error("hem_level_mem: node of %0d entries written, %0d fit", node_i.count, ENTRIES);
  end

  assert property (@(posedge clk) disable iff (!rst_n) en_i |-> addr_i < PTR_W'(DEPTH))
  else $error("hem_level_mem: pointer %0d outside %0d words", addr_i, DEPTH);
`endif

endmodule
