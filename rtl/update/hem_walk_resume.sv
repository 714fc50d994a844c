// Resume table of the range walk: the cursor code of a suspended walk, one row per partition.
module hem_walk_resume
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              lookup_i,      // request accepted last cycle
    input  logic              take_i,        // cycle after the lookup
    input  logic [ VRF_W-1:0] vrf_i,
    input  logic              family_i,
    input  logic              store_i,
    input  logic [ADDR_W-1:0] store_addr_i,
    input  logic [CODE_W-1:0] store_code_i,
    output logic              hit_o,         // row of this VRF
    output logic              room_o,        // a row to stop in
    output logic [ADDR_W-1:0] addr_o,
    output logic [CODE_W-1:0] code_o
);

  // A VRF belongs to one partition and a partition holds at most one
  // suspended walk, so the rows never run out unless a suspended walk is
  // dropped.
  localparam int unsigned ROWS = CFG.partitions;
  localparam int unsigned ROW_W = $clog2(ROWS);

  logic [  ROWS-1:0]             valid_q;
  logic [  ROWS-1:0][ VRF_W-1:0] vrf_q;
  logic [  ROWS-1:0]             family_q;
  logic [  ROWS-1:0][ADDR_W-1:0] addr_q;
  logic [  ROWS-1:0][CODE_W-1:0] code_q;
  logic [  ROWS-1:0]             match;
  logic                          hit_q;
  logic [ ROW_W-1:0]             row_q;  // row of this VRF, else a free one
  logic                          room_q;
  logic [ADDR_W-1:0]             addr_sel_q;
  logic [CODE_W-1:0]             code_sel_q;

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
      addr_sel_q <= '0;
      code_sel_q <= '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (match[row]) begin
          addr_sel_q <= addr_q[row];
          code_sel_q <= code_q[row];
        end
      end
    end
  end

  assign hit_o  = hit_q;
  assign room_o = room_q;
  assign addr_o = addr_sel_q;
  assign code_o = code_sel_q;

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
      vrf_q[row_q]    <= vrf_i;
      family_q[row_q] <= family_i;
      addr_q[row_q]   <= store_addr_i;
      code_q[row_q]   <= store_code_i;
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
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
