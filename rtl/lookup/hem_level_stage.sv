// One level of the search: memory read, correction and 16-way select.
module hem_level_stage
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned STAGE = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  hem_pipe_t           pipe_i,
    output hem_pipe_t           pipe_o,
    // Ports of a family without a memory here are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  hem_mnt_node_t [1:0] mnt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output hem_tap_node_t [1:0] tap_o,
    output hem_ecc_event_t      ecc_event_o  // lookups only
);

  localparam int unsigned FAMILIES = 2;

  // READ CYCLE
  // A record reads from its root stage down. Records with an error stop
  // reading, so a bad pointer is never followed.
  logic                                search;
  logic      [FAMILIES-1:0]            pipe_read;
  logic      [FAMILIES-1:0]            tap_read;
  logic      [FAMILIES-1:0][PTR_W-1:0] read_addr;
  hem_node_t [FAMILIES-1:0]            ram_node;
  hem_ecc_e  [FAMILIES-1:0]            ram_ecc;
  logic      [FAMILIES-1:0][SECDED_GRANULE_IDX_W-1:0] ram_granule;
  logic      [FAMILIES-1:0][SECDED_SYND_W-1:0] ram_syndrome;

  logic                                at_or_below_root;

  if (STAGE >= MAX_STAGES - 1) begin : g_bottom
    assign at_or_below_root = 1'b1;
  end else begin : g_compare
    assign at_or_below_root = pipe_i.root_stage <= STAGE_W'(STAGE);
  end

  // A sibling probe of a tree whose root is a leaf has no sibling to read.
  logic leaf_root_sibling;

  if (STAGE == CFG.stages - 1) begin : g_leaf_root
    assign leaf_root_sibling = pipe_i.probe && pipe_i.sibling
        && pipe_i.root_stage == STAGE_W'(STAGE);
  end else begin : g_no_leaf_root
    assign leaf_root_sibling = 1'b0;
  end

  assign search = (pipe_i.valid || pipe_i.probe) && pipe_i.root_valid && !pipe_i.error
      && at_or_below_root && !leaf_root_sibling;

  for (genvar f = 0; f < FAMILIES; f++) begin : g_family
    if (has_memory(CFG, 1'(f), STAGE)) begin : g_mem
      assign pipe_read[f] = search && (pipe_i.family == 1'(f));
      assign tap_read[f]  = (pipe_read[f] && pipe_i.probe) || (mnt_i[f].op == MNT_READ);
      assign read_addr[f] = (mnt_i[f].op != MNT_NONE) ? mnt_i[f].addr : pipe_i.ptr;

      hem_level_mem #(
          .CFG   (CFG),
          .FAMILY(1'(f)),
          .STAGE (STAGE)
      ) u_mem (
          .clk       (clk),
          .rst_n     (rst_n),
          .en_i      (pipe_read[f] || (mnt_i[f].op != MNT_NONE)),
          .write_i   (mnt_i[f].op == MNT_WRITE),
          .addr_i    (read_addr[f]),
          .node_i    (mnt_i[f].node),
          .node_o    (ram_node[f]),
          .ecc_o     (ram_ecc[f]),
          .granule_o (ram_granule[f]),
          .syndrome_o(ram_syndrome[f])
      );
    end else begin : g_no_mem
      assign pipe_read[f] = 1'b0;
      assign tap_read[f]  = 1'b0;
      assign read_addr[f] = '0;
      assign ram_node[f]  = '0;
      assign ram_ecc[f]   = ECC_CLEAN;
      assign ram_granule[f] = '0;
      assign ram_syndrome[f] = '0;
    end
  end

  // CORRECT CYCLE
  hem_pipe_t                           pipe_q1;
  logic                                read_q1;
  logic      [FAMILIES-1:0]            tap_q1;
  logic      [FAMILIES-1:0][PTR_W-1:0] tap_ptr_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q1    <= '0;
      read_q1    <= 1'b0;
      tap_q1     <= '0;
      tap_ptr_q1 <= '0;
    end else begin
      pipe_q1    <= pipe_i;
      read_q1    <= |pipe_read;
      tap_q1     <= tap_read;
      tap_ptr_q1 <= read_addr;
    end
  end

  // The RAM word is corrected on its way into node_q2. The outcome follows in
  // ecc_q2, which is reset because it steers the error bit of the record.
  hem_pipe_t                           pipe_q2;
  logic                                read_q2;
  logic      [FAMILIES-1:0]            tap_q2;
  logic      [FAMILIES-1:0][PTR_W-1:0] tap_ptr_q2;
  hem_node_t [FAMILIES-1:0]            node_q2;
  hem_ecc_e  [FAMILIES-1:0]            ecc_q2;
  logic      [FAMILIES-1:0][SECDED_GRANULE_IDX_W-1:0] granule_q2;
  logic      [FAMILIES-1:0][SECDED_SYND_W-1:0] syndrome_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_q2    <= '0;
      read_q2    <= 1'b0;
      tap_q2     <= '0;
      tap_ptr_q2 <= '0;
    end else begin
      pipe_q2    <= pipe_q1;
      read_q2    <= read_q1;
      tap_q2     <= tap_q1;
      tap_ptr_q2 <= tap_ptr_q1;
    end
  end

  // Classes without a memory here register a constant zero word.
  always_ff @(posedge clk) begin
    for (int unsigned f = 0; f < FAMILIES; f++) begin
      if (read_q1 || tap_q1[f]) begin
        node_q2[f]     <= ram_node[f];
        granule_q2[f]  <= ram_granule[f];
        syndrome_q2[f] <= ram_syndrome[f];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_q2 <= '{default: ECC_CLEAN};
    end else begin
      for (int unsigned f = 0; f < FAMILIES; f++) begin
        if (read_q1 || tap_q1[f]) begin
          ecc_q2[f] <= ram_ecc[f];
        end
      end
    end
  end

  for (genvar f = 0; f < FAMILIES; f++) begin : g_tap
    assign tap_o[f] = '{
            valid: tap_q2[f],
            wave: pipe_q2.wave,
            ecc: ecc_q2[f],
            ptr: tap_ptr_q2[f],
            node: node_q2[f]
        };
  end

  // ECC EVENT
  // A lookup that read an uncorrectable word turns into an error record below.
  // Probes and maintenance reads report through their taps instead.
  logic read_ecc_error;

  assign read_ecc_error = read_q2 && ecc_q2[pipe_q2.family] == ECC_UNCORRECTABLE;

  assign ecc_event_o = '{
          valid: read_q2 && pipe_q2.valid && ecc_q2[pipe_q2.family] != ECC_CLEAN,
          ecc: ecc_q2[pipe_q2.family],
          source: CLASS_W'(class_of(pipe_q2.family, STAGE)),
          word: tap_ptr_q2[pipe_q2.family],
          granule: granule_q2[pipe_q2.family],
          syndrome: syndrome_q2[pipe_q2.family]
      };

  // COMPARE AND SELECT
  // Entries ascend, so the compare bits form a thermometer code and the
  // candidate and child are picked with one-hot muxes instead of a rank sum.
  logic       [FAMILIES-1:0]            cand_hit;
  hem_value_t [FAMILIES-1:0]            cand_value;
  logic       [FAMILIES-1:0][PTR_W-1:0] child_ptr;
  logic       [FAMILIES-1:0][PTR_W-1:0] sibling_ptr;
  logic       [FAMILIES-1:0]            node_empty;

  for (genvar f = 0; f < FAMILIES; f++) begin : g_select
    if (has_memory(CFG, 1'(f), STAGE)) begin : g_mem
      localparam int unsigned ENTRIES = max_entries(CFG, 1'(f));
      localparam int unsigned KEY_BITS = key_width(CFG, 1'(f));

      logic [ENTRIES:0] not_above;

      always_comb begin
        not_above = '0;
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          not_above[e] = (COUNT_W'(e) < node_q2[f].count)
              && ({node_q2[f].entries[e].addr[KEY_BITS-1:0], node_q2[f].entries[e].code}
                  <= {pipe_q2.key[KEY_BITS-1:0], pipe_q2.code});
        end
      end

      always_comb begin
        cand_value[f] = '0;
        child_ptr[f]  = not_above[0] ? '0 : node_q2[f].children[0];
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          if (not_above[e] && !not_above[e+1]) begin
            cand_value[f] = cand_value[f] | node_q2[f].entries[e].value;
            child_ptr[f]  = child_ptr[f] | node_q2[f].children[e+1];
          end
        end
      end

      assign cand_hit[f] = not_above[0];

      // Neighbour of child r: r + 1 while r is below the count, else r - 1.
      logic [ENTRIES:0] selected;
      logic [ENTRIES:0] used;
      logic [ENTRIES:0] neighbour;

      always_comb begin
        for (int unsigned c = 0; c <= ENTRIES; c++) begin
          selected[c] = (c == 0 || not_above[c == 0 ? 0 : c-1]) && !not_above[c];
          used[c] = c < ENTRIES && COUNT_W'(c) < node_q2[f].count;
        end
        for (int unsigned c = 0; c <= ENTRIES; c++) begin
          neighbour[c] = (c >= 1 && selected[c == 0 ? 0 : c-1] && used[c == 0 ? 0 : c-1])
              || (c < ENTRIES && selected[c < ENTRIES ? c+1 : 0] && !used[c < ENTRIES ? c+1 : 0]);
        end
      end

      always_comb begin
        sibling_ptr[f] = '0;
        for (int unsigned c = 0; c <= ENTRIES; c++) begin
          if (neighbour[c]) begin
            sibling_ptr[f] = sibling_ptr[f] | node_q2[f].children[c];
          end
        end
      end

      assign node_empty[f] = node_q2[f].count == '0;
    end else begin : g_no_mem
      assign cand_hit[f]    = 1'b0;
      assign cand_value[f]  = '0;
      assign child_ptr[f]   = '0;
      assign sibling_ptr[f] = '0;
      assign node_empty[f]  = 1'b1;
    end
  end

  // SIBLING PROBE
  // Above the leaves a sibling probe leaves its key's path for the
  // neighbouring child. A node without entries has none, so the probe stops
  // there as a record with an error does.
  logic sibling_step;

  if (STAGE + 2 == CFG.stages) begin : g_sibling
    assign sibling_step = read_q2 && pipe_q2.probe && pipe_q2.sibling;
  end else begin : g_no_sibling
    assign sibling_step = 1'b0;
  end

  hem_pipe_t pipe_next;

  always_comb begin
    pipe_next = pipe_q2;
    if (read_ecc_error) begin
      pipe_next.error = 1'b1;
    end else if (sibling_step && node_empty[pipe_q2.family]) begin
      pipe_next.error = 1'b1;
    end else if (read_q2) begin
      pipe_next.ptr = sibling_step ? sibling_ptr[pipe_q2.family] : child_ptr[pipe_q2.family];
      if (cand_hit[pipe_q2.family]) begin
        pipe_next.cand_valid = 1'b1;
        pipe_next.cand       = cand_value[pipe_q2.family];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_o <= '0;
    end else begin
      pipe_o <= pipe_next;
    end
  end


  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  for (genvar f = 0; f < FAMILIES; f++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) !(mnt_i[f].op != MNT_NONE && pipe_read[f]))
    else $error("stage %0d family %0d: maintenance op while the pipeline reads", STAGE, f);

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(mnt_i[f].op))
    else $error("stage %0d family %0d: unknown maintenance op", STAGE, f);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_i.valid && pipe_i.probe))
  else $error("stage %0d: record is both a lookup and a probe", STAGE);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (pipe_i.valid || pipe_i.probe) && pipe_i.root_valid && !pipe_i.error
                   && 32'(pipe_i.root_stage) + 1 <= STAGE |-> has_memory(
      CFG, pipe_i.family, STAGE
  ))
  else $error("stage %0d: record below its root finds no memory", STAGE);

  assert property (@(posedge clk) disable iff (!rst_n) read_ecc_error |=> pipe_o.error)
  else $error("stage %0d: uncorrectable word did not stop the record", STAGE);

  assert property (@(posedge clk) disable iff (!rst_n) read_q2 |-> !$isunknown(pipe_next))
  else $error("stage %0d: unknown node word on the lookup path", STAGE);

  if (STAGE == CFG.stages - 1) begin : g_leaf
    assert property (@(posedge clk) disable iff (!rst_n)
                     (pipe_i.valid || pipe_i.probe) && pipe_i.root_valid && !pipe_i.error
                     && !leaf_root_sibling |-> search)
    else $error("stage %0d: record with a valid root skipped the leaf stage", STAGE);
  end
`endif

endmodule
