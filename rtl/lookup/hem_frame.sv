// Free-running frame counter that places the reserved slot.
module hem_frame
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [SLOT_W-1:0] slot_o
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CFG.frame_len - 1);

  // Slot 0 is the first cycle after reset release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o <= '0;
    end else if (slot_o == LAST_SLOT) begin
      slot_o <= '0;
    end else begin
      slot_o <= slot_o + 1'b1;
    end
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  initial begin
    assert (CFG.frame_len >= 2)
    else $error("hem_frame: a frame needs at least two slots");
  end

  assert property (@(posedge clk) disable iff (!rst_n) slot_o <= LAST_SLOT)
  else $error("hem_frame: slot %0d past the frame", slot_o);

  assert property (@(posedge clk) disable iff (!rst_n) rst_n && slot_o != LAST_SLOT |=> slot_o == $past(
      slot_o
  ) + 1'b1)
  else $error("hem_frame: slot skipped");
`endif

endmodule
