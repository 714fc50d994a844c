// Split of a wide node at its left count into two nodes and the median between them.
module hem_node_halves
  import hem_pkg::*;
#(
    parameter int unsigned WIDE = MAX_ENTRIES + 2,  // entries of the wide node
    parameter int unsigned WIDE_CHILDREN = MAX_CHILDREN + 1,
    parameter int unsigned POS_W = COUNT_W + 1  // entry positions of the wide node
) (
    input  hem_entry_t [         WIDE-1:0]            entries_i,
    input  logic       [WIDE_CHILDREN-1:0][PTR_W-1:0] children_i,
    input  logic       [        POS_W-1:0]            left_count_i,
    input  logic       [        POS_W-1:0]            right_count_i,
    output hem_node_t                                 left_o,
    output hem_node_t                                 right_o,
    output hem_entry_t                                median_o
);

  typedef logic [POS_W-1:0] pos_t;

  // MEDIAN
  always_comb begin
    median_o = '0;
    for (int unsigned j = 0; j < WIDE; j++) begin
      if (pos_t'(j) == left_count_i) begin
        median_o = entries_i[j];
      end
    end
  end

  // HALVES
  // The left node keeps the first entries and the right node starts after
  // the median. Slots past a node's count are zero. A wide node of a small
  // configuration can be narrower than a node, so it is read through a copy
  // padded with zeros to at least a node's width.
  localparam int unsigned PAD_ENTRIES = WIDE > MAX_ENTRIES ? WIDE : MAX_ENTRIES;
  localparam int unsigned PAD_CHILDREN = WIDE_CHILDREN > MAX_CHILDREN ? WIDE_CHILDREN : MAX_CHILDREN;

  hem_entry_t [ PAD_ENTRIES-1:0]            entries;
  logic       [PAD_CHILDREN-1:0][PTR_W-1:0] children;

  always_comb begin
    entries                     = '0;
    children                    = '0;
    entries[WIDE-1:0]           = entries_i;
    children[WIDE_CHILDREN-1:0] = children_i;
  end

  always_comb begin
    left_o.count  = left_count_i[COUNT_W-1:0];
    right_o.count = right_count_i[COUNT_W-1:0];
    for (int unsigned j = 0; j < MAX_ENTRIES; j++) begin
      hem_entry_t right_entry;
      right_entry = '0;
      for (int unsigned k = 0; k < WIDE; k++) begin
        if (pos_t'(k) == pos_t'(j) + left_count_i + 1'b1) begin
          right_entry = entries_i[k];
        end
      end
      left_o.entries[j]  = pos_t'(j) < left_count_i ? entries[j] : '0;
      right_o.entries[j] = pos_t'(j) < right_count_i ? right_entry : '0;
    end
    for (int unsigned j = 0; j < MAX_CHILDREN; j++) begin
      logic [PTR_W-1:0] right_child;
      right_child = '0;
      for (int unsigned k = 0; k < WIDE_CHILDREN; k++) begin
        if (pos_t'(k) == pos_t'(j) + left_count_i + 1'b1) begin
          right_child = children_i[k];
        end
      end
      left_o.children[j]  = pos_t'(j) <= left_count_i ? children[j] : '0;
      right_o.children[j] = pos_t'(j) <= right_count_i ? right_child : '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert ((1 << POS_W) > WIDE && (1 << POS_W) > WIDE_CHILDREN)
    else $error("hem_node_halves: %0d position bits cannot count the wide node", POS_W);
  end
`endif

endmodule
