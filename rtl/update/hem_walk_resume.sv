// Resume table of the range walk: the exact cursor of a suspended walk, one row per partition.
module hem_walk_resume
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              lookup_i,              // request accepted last cycle
    input  logic              take_i,                // cycle after the lookup
    input  logic [ VRF_W-1:0] vrf_i,
    input  logic              family_i,
    input  logic              store_i,
    input  logic [ADDR_W-1:0] store_addr_i,
    input  logic [CODE_W-1:0] store_code_i,
    input  logic              store_second_valid_i,
    input  logic [ADDR_W-1:0] store_second_addr_i,
    input  logic [CODE_W-1:0] store_second_code_i,
    output logic              hit_o,                 // row of this VRF
    output logic              room_o,                // a row to stop in
    output logic [ADDR_W-1:0] addr_o,
    output logic [CODE_W-1:0] code_o,
    output logic              second_valid_o,
    output logic [ADDR_W-1:0] second_addr_o,
    output logic [CODE_W-1:0] second_code_o
);

  // A VRF belongs to one partition and a partition holds at most one
  // suspended walk, so the rows never run out unless a suspended walk is
  // dropped.
  localparam int unsigned ROWS = CFG.partitions;
  localparam int unsigned ROW_W = $clog2(ROWS);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [CODE_W-1:0] code;
    logic              second_valid;  // lane 1 probes the next sibling
    logic [ADDR_W-1:0] second_addr;
    logic [CODE_W-1:0] second_code;
  } cursor_t;

  logic    [ ROWS-1:0]            valid_q;
  logic    [ ROWS-1:0][VRF_W-1:0] vrf_q;
  logic    [ ROWS-1:0]            family_q;
  cursor_t [ ROWS-1:0]            cursor_q;
  logic    [ ROWS-1:0]            match;
  logic                           hit_q;
  logic    [ROW_W-1:0]            row_q;  // row of this VRF, else a free one
  logic                           room_q;
  cursor_t                        cursor_sel_q;

  // LOOKUP
  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      match[row] = valid_q[row] && vrf_q[row] == vrf_i && family_q[row] == family_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q  <= 1'b0;
      room_q <= 1'b0;
      row_q  <= '0;
    end else if (lookup_i) begin
      hit_q  <= match != '0;
      room_q <= match != '0 || valid_q != '1;
      row_q  <= '0;
      for (int unsigned row = ROWS; row > 0; row--) begin
        if (!valid_q[row-1]) begin
          row_q <= ROW_W'(row - 1);
        end
      end
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (match[row]) begin
          row_q <= ROW_W'(row);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_i) begin
      cursor_sel_q <= '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (match[row]) begin
          cursor_sel_q <= cursor_q[row];
        end
      end
    end
  end

  assign hit_o          = hit_q;
  assign room_o         = room_q;
  assign addr_o         = cursor_sel_q.addr;
  assign code_o         = cursor_sel_q.code;
  assign second_valid_o = cursor_sel_q.second_valid;
  assign second_addr_o  = cursor_sel_q.second_addr;
  assign second_code_o  = cursor_sel_q.second_code;

  // ROWS
  // The row of this VRF is used once, then cleared or written again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (take_i && hit_q) begin
      valid_q[row_q] <= 1'b0;
    end else if (store_i) begin
      valid_q[row_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (store_i) begin
      vrf_q[row_q] <= vrf_i;
      family_q[row_q] <= family_i;
      cursor_q[row_q] <= '{
          addr: store_addr_i,
          code: store_code_i,
          second_valid: store_second_valid_i,
          second_addr: store_second_addr_i,
          second_code: store_second_code_i
      };
    end
  end

  // ASSERTIONS
  // Lint reads the reset in disable iff as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) store_i |-> room_o)
  else $error("hem_walk_resume: cursor stored with no row");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match))
  else $error("hem_walk_resume: two rows for one VRF");

  assert property (@(posedge clk) disable iff (!rst_n)
      store_i && store_second_valid_i |-> {store_second_addr_i, store_second_code_i} >
      {store_addr_i, store_code_i})
  else $error("hem_walk_resume: second key not above the cursor");
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
