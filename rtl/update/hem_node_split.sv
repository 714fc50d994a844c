// Insert of a separator into a node and split of an overfull node, over two cycles.
module hem_node_split
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start_i,
    input  logic                         family_i,
    input  logic                         insert_i,       // insert carry_i, else take the wide node
    input  logic       [      COUNT_W:0] wide_count_i,
    input  hem_entry_t [MAX_ENTRIES+1:0] wide_entries_i,  // leaf after its edit, no children
    input  hem_node_t                    node_i,
    input  logic       [      COUNT_W:0] index_i,        // child slot that split below
    input  hem_entry_t                   carry_i,        // median of the split below
    input  logic       [        PTR_W-1:0] left_ptr_i,
    input  logic       [        PTR_W-1:0] right_ptr_i,
    output logic                         done_o,
    output logic                         fits_o,
    output hem_node_t                    whole_o,
    output hem_node_t                    left_o,
    output hem_node_t                    right_o,
    output hem_entry_t                   median_o
);

  localparam int unsigned WIDE = MAX_ENTRIES + 2;
  localparam int unsigned WIDE_CHILDREN = MAX_CHILDREN + 1;
  localparam int unsigned POS_W = COUNT_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  // PIPELINE VALIDS
  logic wide_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_valid_q <= 1'b0;
      done_o       <= 1'b0;
    end else begin
      wide_valid_q <= start_i;
      done_o       <= wide_valid_q;
    end
  end

  // STAGE 1: WIDE NODE
  function automatic int unsigned entry_below(int unsigned j);
    return (j >= 1 && j - 1 < MAX_ENTRIES) ? j - 1 : 0;
  endfunction

  function automatic int unsigned child_below(int unsigned j);
    return (j >= 1 && j - 1 < MAX_CHILDREN) ? j - 1 : 0;
  endfunction

  pos_t                                 wide_count_q;
  hem_entry_t [         WIDE-1:0]       wide_entries_q;
  logic       [WIDE_CHILDREN-1:0][PTR_W-1:0] wide_children_q;

  always_ff @(posedge clk) begin
    if (start_i) begin
      if (insert_i) begin
        for (int unsigned j = 0; j < WIDE; j++) begin
          pos_t slot;
          slot = pos_t'(j);
          if (slot < index_i) begin
            wide_entries_q[j] <= j < MAX_ENTRIES ? node_i.entries[j] : '0;
          end else if (slot == index_i) begin
            wide_entries_q[j] <= carry_i;
          end else begin
            wide_entries_q[j] <= j >= 1 && j - 1 < MAX_ENTRIES ? node_i.entries[entry_below(j)] : '0;
          end
        end
        for (int unsigned j = 0; j < WIDE_CHILDREN; j++) begin
          pos_t slot;
          slot = pos_t'(j);
          if (slot < index_i) begin
            wide_children_q[j] <= j < MAX_CHILDREN ? node_i.children[j] : '0;
          end else if (slot == index_i) begin
            wide_children_q[j] <= left_ptr_i;
          end else if (slot == index_i + 1'b1) begin
            wide_children_q[j] <= right_ptr_i;
          end else begin
            wide_children_q[j] <= j >= 1 ? node_i.children[child_below(j)] : '0;
          end
        end
        wide_count_q <= pos_t'(node_i.count) + 1'b1;
      end else begin
        wide_entries_q  <= wide_entries_i;
        wide_children_q <= '0;
        wide_count_q    <= wide_count_i;
      end
    end
  end

  // STAGE 2: SPLIT
  // The left half takes floor((n - 1) / 2) entries, so both halves of a node
  // one or two over full hold at least the minimum fill.
  pos_t       left_count;
  pos_t       right_count;
  hem_node_t  left_half;
  hem_node_t  right_half;
  hem_entry_t median;

  assign left_count  = (wide_count_q - 1'b1) >> 1;
  assign right_count = wide_count_q - 1'b1 - left_count;

  hem_node_halves #(
      .WIDE         (WIDE),
      .WIDE_CHILDREN(WIDE_CHILDREN),
      .POS_W        (POS_W)
  ) u_halves (
      .entries_i    (wide_entries_q),
      .children_i   (wide_children_q),
      .left_count_i (left_count),
      .right_count_i(right_count),
      .left_o       (left_half),
      .right_o      (right_half),
      .median_o     (median)
  );

  always_ff @(posedge clk) begin
    if (wide_valid_q) begin
      fits_o <= 32'(wide_count_q) <= max_entries(CFG, family_i);

      whole_o.count <= wide_count_q[COUNT_W-1:0];
      for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
        whole_o.entries[j] <= wide_entries_q[j];
      end
      for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
        whole_o.children[j] <= wide_children_q[j];
      end

      left_o   <= left_half;
      right_o  <= right_half;
      median_o <= median;
    end
  end

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      start_i && insert_i |-> 32'(node_i.count) <= max_entries(CFG, family_i)
      && index_i <= (COUNT_W + 1)'(node_i.count))
  else $error("hem_node_split: insert into a node past its count");

  assert property (@(posedge clk) disable iff (!rst_n)
      wide_valid_q |-> 32'(wide_count_q) <= max_entries(CFG, family_i) + 2)
  else $error("hem_node_split: node %0d entries over full", wide_count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      wide_valid_q && 32'(wide_count_q) > max_entries(CFG, family_i)
      |-> 32'(left_count) >= min_entries(CFG, family_i)
      && 32'(right_count) >= min_entries(CFG, family_i)
      && 32'(right_count) <= max_entries(CFG, family_i))
  else $error("hem_node_split: split halves %0d and %0d outside the fill limits", left_count,
              right_count);
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
