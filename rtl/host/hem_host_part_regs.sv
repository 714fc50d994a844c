// Per-partition ring and weight registers of the AXI4-Lite port.
module hem_host_part_regs
  import hem_pkg::*;
  import hem_host_regs_pkg::*;
  import hem_ring_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned P = CFG.partitions,
    localparam int unsigned PART_IDX_W = (P > 1) ? $clog2(P) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            write_i,
    input  logic             [PART_IDX_W-1:0]               write_part_i,
    input  logic             [PART_OFF_W-1:0]               write_offset_i,
    input  logic             [    WORD_W-1:0]               wdata_i,
    input  logic             [           3:0]               wstrb_i,
    input  logic             [PART_IDX_W-1:0]               read_part_i,
    input  logic             [PART_OFF_W-1:0]               read_offset_i,
    output logic             [    WORD_W-1:0]               read_value_o,
    output hem_ring_cfg_t    [         P-1:0]               ring_cfg_o,
    output logic             [         P-1:0]               ring_restart_o,
    input  hem_ring_status_t [         P-1:0]               ring_status_i,
    output logic             [         P-1:0][WEIGHT_W-1:0] weight_o
);

  // REGISTERS
  logic [     P-1:0][HOST_ADDR_W-1:0] cmd_base_q;
  logic [     P-1:0][RING_LOG2_W-1:0] cmd_size_q;
  logic [     P-1:0][ RING_IDX_W-1:0] cmd_prod_q;
  logic [     P-1:0][HOST_ADDR_W-1:0] cpl_base_q;
  logic [     P-1:0][RING_LOG2_W-1:0] cpl_size_q;
  logic [     P-1:0][ RING_IDX_W-1:0] cpl_cons_q;
  logic [     P-1:0][   WEIGHT_W-1:0] weight_q;
  logic [     P-1:0]                  enable_q;
  logic [     P-1:0]                  restart_q;
  logic [WORD_W-1:0]                  part_old;
  logic [WORD_W-1:0]                  part_new;

  always_comb begin
    part_old = '0;
    case (write_offset_i)
      REG_CMD_BASE_LO: part_old = cmd_base_q[write_part_i][31:0];
      REG_CMD_BASE_HI: part_old = cmd_base_q[write_part_i][63:32];
      REG_CMD_SIZE:    part_old = WORD_W'(cmd_size_q[write_part_i]);
      REG_CMD_PROD:    part_old = WORD_W'(cmd_prod_q[write_part_i]);
      REG_CPL_BASE_LO: part_old = cpl_base_q[write_part_i][31:0];
      REG_CPL_BASE_HI: part_old = cpl_base_q[write_part_i][63:32];
      REG_CPL_SIZE:    part_old = WORD_W'(cpl_size_q[write_part_i]);
      REG_CPL_CONS:    part_old = WORD_W'(cpl_cons_q[write_part_i]);
      REG_WEIGHT:      part_old = WORD_W'(weight_q[write_part_i]);
      REG_CTRL:        part_old = WORD_W'(enable_q[write_part_i]);
      default:         part_old = '0;
    endcase
  end

  assign part_new = merge_bytes(part_old, wdata_i, wstrb_i);

  for (genvar p = 0; p < P; p++) begin : g_part
    logic selected;
    logic locked;

    assign selected = write_i && write_part_i == PART_IDX_W'(p);
    assign locked   = enable_q[p];

    // Ring geometry is frozen while the ring is enabled.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_base_q[p] <= '0;
        cmd_size_q[p] <= RING_LOG2_W'(1);
        cmd_prod_q[p] <= '0;
        cpl_base_q[p] <= '0;
        cpl_size_q[p] <= RING_LOG2_W'(1);
        cpl_cons_q[p] <= '0;
        weight_q[p]   <= WEIGHT_W'(1);
        enable_q[p]   <= 1'b0;
        restart_q[p]  <= 1'b0;
      end else begin
        restart_q[p] <= selected && write_offset_i == REG_CTRL && wstrb_i[0] && wdata_i[1];
        if (selected) begin
          case (write_offset_i)
            REG_CMD_BASE_LO: begin
              if (!locked) cmd_base_q[p][31:0] <= {part_new[31:CMD_SHIFT], CMD_SHIFT'(0)};
            end
            REG_CMD_BASE_HI: begin
              if (!locked) cmd_base_q[p][63:32] <= part_new;
            end
            REG_CMD_SIZE: begin
              if (!locked) cmd_size_q[p] <= part_new[RING_LOG2_W-1:0];
            end
            REG_CMD_PROD: cmd_prod_q[p] <= part_new[RING_IDX_W-1:0] & ring_mask(cmd_size_q[p]);
            REG_CPL_BASE_LO: begin
              if (!locked) cpl_base_q[p][31:0] <= {part_new[31:CPL_SHIFT], CPL_SHIFT'(0)};
            end
            REG_CPL_BASE_HI: begin
              if (!locked) cpl_base_q[p][63:32] <= part_new;
            end
            REG_CPL_SIZE: begin
              if (!locked) cpl_size_q[p] <= part_new[RING_LOG2_W-1:0];
            end
            REG_CPL_CONS: cpl_cons_q[p] <= part_new[RING_IDX_W-1:0] & ring_mask(cpl_size_q[p]);
            REG_WEIGHT:   weight_q[p] <= part_new[WEIGHT_W-1:0];
            REG_CTRL:     enable_q[p] <= part_new[0];
            default:      ;
          endcase
        end
      end
    end

    assign ring_cfg_o[p].enable        = enable_q[p];
    assign ring_cfg_o[p].cmd_base      = cmd_base_q[p];
    assign ring_cfg_o[p].cmd_size_log2 = cmd_size_q[p];
    assign ring_cfg_o[p].cmd_prod      = cmd_prod_q[p];
    assign ring_cfg_o[p].cpl_base      = cpl_base_q[p];
    assign ring_cfg_o[p].cpl_size_log2 = cpl_size_q[p];
    assign ring_cfg_o[p].cpl_cons      = cpl_cons_q[p];
    assign ring_restart_o[p]           = restart_q[p];
    assign weight_o[p]                 = (weight_q[p] == '0) ? WEIGHT_W'(1) : weight_q[p];
  end

  // READ
  always_comb begin
    hem_ring_cfg_t ring;
    ring = ring_cfg_o[read_part_i];
    case (read_offset_i)
      REG_CMD_BASE_LO: read_value_o = ring.cmd_base[31:0];
      REG_CMD_BASE_HI: read_value_o = ring.cmd_base[63:32];
      REG_CMD_SIZE:    read_value_o = WORD_W'(ring.cmd_size_log2);
      REG_CMD_PROD:    read_value_o = WORD_W'(ring.cmd_prod);
      REG_CMD_CONS:    read_value_o = WORD_W'(ring_status_i[read_part_i].cmd_cons);
      REG_CPL_BASE_LO: read_value_o = ring.cpl_base[31:0];
      REG_CPL_BASE_HI: read_value_o = ring.cpl_base[63:32];
      REG_CPL_SIZE:    read_value_o = WORD_W'(ring.cpl_size_log2);
      REG_CPL_PROD:    read_value_o = WORD_W'(ring_status_i[read_part_i].cpl_prod);
      REG_CPL_CONS:    read_value_o = WORD_W'(ring.cpl_cons);
      REG_WEIGHT:      read_value_o = WORD_W'(weight_q[read_part_i]);
      REG_CTRL:        read_value_o = WORD_W'(ring.enable);
      REG_PART_STATUS: begin
        read_value_o = WORD_W'({
          ring_status_i[read_part_i].cpl_phase,
          ring_status_i[read_part_i].error_resp,
          ring_status_i[read_part_i].stopped
        });
      end
      default:         read_value_o = '0;
    endcase
  end

  // ASSERTIONS
  // The reset in disable iff looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) write_i |-> int'(write_part_i) < P)
  else $error("hem_host_part_regs: write to a partition outside the configuration");

  for (genvar p = 0; p < P; p++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) enable_q[p] |=> $stable(
        {cmd_base_q[p], cmd_size_q[p], cpl_base_q[p], cpl_size_q[p]}
    ))
    else $error("hem_host_part_regs: ring %0d geometry changed while enabled", p);
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
