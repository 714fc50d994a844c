// Memory ports of the maintenance sequencer: held operations and port registers.
module hem_maint_ports
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    parameter int unsigned FLIGHTS = 3,  // waves in flight at once
    parameter int unsigned PHASE_W = 6,  // cycle count of a wave in flight
    parameter int unsigned INIT_W = 8,  // init word counter width
    localparam int unsigned OPS = WAVE_WRITES,
    localparam int unsigned FLIGHT_W = FLIGHTS > 1 ? $clog2(FLIGHTS) : 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_run_i,
    input  logic             [   INIT_W-1:0]                 init_count_i,
    input  logic                                             accept_i,
    input  logic                                             accept_wave_i,
    input  logic             [ FLIGHT_W-1:0]                 next_entry_i,
    input  hem_wave_op_t     [      OPS-1:0]                 offered_ops_i,
    input  hem_ovf_probe_t                                   ovf_probe_i,
    input  logic             [WAVE_ID_W-1:0]                 wave_id_i,
    input  logic             [  FLIGHTS-1:0]                 busy_i,
    input  logic             [  FLIGHTS-1:0][   PHASE_W-1:0] phase_i,
    output hem_mnt_root_t                                    mnt_root_o,
    output hem_mnt_default_t                                 mnt_default_o,
    output hem_mnt_node_t    [          1:0][MAX_STAGES-1:0] mnt_node_o,
    output hem_mnt_ovf_t                                     mnt_ovf_o,
    output hem_ovf_probe_t                                   ovf_probe_o
);

  localparam int unsigned TABLE_WORDS = 2 * CFG.vrfs;  // root and default, both families
  localparam int unsigned SOURCES = FLIGHTS * OPS;

  // Cycle of the wave in which an operation meets its memory.
  function automatic int unsigned op_offset(hem_target_e target, logic [STAGE_W-1:0] stage);
    case (target)
      TGT_ROOT:    return OFF_ROOT;
      TGT_DEFAULT: return off_default(CFG);
      TGT_OVF:     return OFF_OVF;
      default:     return off_stage(int'(stage));
    endcase
  endfunction

  // HELD WAVES
  hem_wave_op_t   [FLIGHTS-1:0][OPS-1:0] held_q;
  hem_ovf_probe_t                        held_ovf_probe_q;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      if (accept_i && next_entry_i == FLIGHT_W'(entry)) begin
        held_q[entry] <= offered_ops_i;
      end
    end
    if (accept_i) begin
      held_ovf_probe_q       <= ovf_probe_i;
      held_ovf_probe_q.valid <= ovf_probe_i.valid && accept_wave_i;
      held_ovf_probe_q.wave  <= wave_id_i;
    end
  end

  // NEXT CYCLE SCHEDULE
  // Selects for the next cycle are decided one cycle ahead, from the offered
  // wave in its accept cycle and from the held copy afterwards.
  hem_wave_op_t [SOURCES-1:0] source;
  logic [FLIGHTS-1:0][PHASE_W-1:0] next_phase;
  logic [SOURCES-1:0] fire;

  always_comb begin
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      if (accept_i && next_entry_i == FLIGHT_W'(entry)) begin
        next_phase[entry] = PHASE_W'(1);
        for (int unsigned i = 0; i < OPS; i++) begin
          source[entry*OPS+i] = offered_ops_i[i];
          fire[entry*OPS+i] = offered_ops_i[i].valid &&
              op_offset(offered_ops_i[i].target, offered_ops_i[i].stage) == 32'd1;
        end
      end else begin
        next_phase[entry] = phase_i[entry] + 1'b1;
        for (int unsigned i = 0; i < OPS; i++) begin
          source[entry*OPS+i] = held_q[entry][i];
          fire[entry*OPS+i] = busy_i[entry] && held_q[entry][i].valid &&
              op_offset(held_q[entry][i].target, held_q[entry][i].stage) == 32'(next_phase[entry]);
        end
      end
    end
  end

  // PORT CONTROL
  hem_mnt_op_e [1:0][MAX_STAGES-1:0] node_op_d;
  hem_mnt_op_e [1:0][MAX_STAGES-1:0] node_op_q;
  logic [1:0][PTR_W-1:0] node_addr_d;
  logic [1:0][PTR_W-1:0] node_addr_q;
  logic [1:0][SOURCES-1:0] node_sel_d;
  logic [1:0][SOURCES-1:0] node_sel_q;

  hem_mnt_op_e root_op_d;
  hem_mnt_op_e root_op_q;
  logic root_family_d;
  logic root_family_q;
  logic [VRF_W-1:0] root_vrf_d;
  logic [VRF_W-1:0] root_vrf_q;
  logic [SOURCES-1:0] root_sel_d;
  logic [SOURCES-1:0] root_sel_q;

  hem_mnt_op_e default_op_d;
  hem_mnt_op_e default_op_q;
  logic default_family_d;
  logic default_family_q;
  logic [VRF_W-1:0] default_vrf_d;
  logic [VRF_W-1:0] default_vrf_q;
  logic [SOURCES-1:0] default_sel_d;
  logic [SOURCES-1:0] default_sel_q;

  logic ovf_write_d;
  logic ovf_write_q;
  logic [OVF_IDX_W-1:0] ovf_index_d;
  logic [OVF_IDX_W-1:0] ovf_index_q;
  logic [SOURCES-1:0] ovf_sel_d;
  logic [SOURCES-1:0] ovf_sel_q;
  logic ovf_probe_due_d;
  logic ovf_probe_due_q;

  logic table_family_d;
  logic [VRF_W-1:0] table_vrf_d;

  // Root and default table words are numbered {family, vrf}.
  always_comb begin
    table_family_d = 32'(init_count_i) >= CFG.vrfs;
    table_vrf_d = table_family_d ? VRF_W'(32'(init_count_i) - CFG.vrfs) : VRF_W'(init_count_i);
  end

  // Only the newest wave can be at the overflow probe offset.
  assign ovf_probe_due_d = accept_wave_i && ovf_probe_i.valid && OFF_OVF == 1;

  always_comb begin
    for (int unsigned family = 0; family < 2; family++) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        node_op_d[family][stage] = MNT_NONE;
      end
    end
    node_addr_d = '0;
    node_sel_d = '0;
    root_op_d = MNT_NONE;
    root_family_d = 1'b0;
    root_vrf_d = '0;
    root_sel_d = '0;
    default_op_d = MNT_NONE;
    default_family_d = 1'b0;
    default_vrf_d = '0;
    default_sel_d = '0;
    ovf_write_d = 1'b0;
    ovf_index_d = '0;
    ovf_sel_d = '0;

    if (init_run_i) begin
      // INIT WORDS
      // Every memory is written in parallel, each up to its own depth, with
      // an all-zero word: an empty node or an invalid record.
      for (int unsigned family = 0; family < 2; family++) begin
        node_addr_d[family] = PTR_W'(init_count_i);
        for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
          if (has_memory(
                  CFG, family[0], stage
              ) && 32'(init_count_i) < depth(
                  CFG, family[0], stage
              )) begin
            node_op_d[family][stage] = MNT_WRITE;
          end
        end
      end
      if (32'(init_count_i) < TABLE_WORDS) begin
        root_op_d        = MNT_WRITE;
        root_family_d    = table_family_d;
        root_vrf_d       = table_vrf_d;
        default_op_d     = MNT_WRITE;
        default_family_d = table_family_d;
        default_vrf_d    = table_vrf_d;
      end
    end else begin
      // WAVE OPERATIONS
      // The offsets of the waves in flight never meet on one port, because
      // the frame length is not a multiple of the stage length.
      for (int unsigned i = 0; i < SOURCES; i++) begin
        if (fire[i]) begin
          case (source[i].target)
            TGT_ROOT: begin
              root_op_d     = source[i].op;
              root_family_d = source[i].family;
              root_vrf_d    = VRF_W'(source[i].addr);
              root_sel_d[i] = 1'b1;
            end
            TGT_DEFAULT: begin
              default_op_d     = source[i].op;
              default_family_d = source[i].family;
              default_vrf_d    = VRF_W'(source[i].addr);
              default_sel_d[i] = 1'b1;
            end
            TGT_OVF: begin
              ovf_write_d  = 1'b1;
              ovf_index_d  = OVF_IDX_W'(source[i].addr);
              ovf_sel_d[i] = 1'b1;
            end
            default: begin
              node_op_d[source[i].family][source[i].stage] = source[i].op;
              node_addr_d[source[i].family] = source[i].addr;
              node_sel_d[source[i].family][i] = 1'b1;
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned family = 0; family < 2; family++) begin
        for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
          node_op_q[family][stage] <= MNT_NONE;
        end
      end
      node_sel_q      <= '0;
      root_op_q       <= MNT_NONE;
      root_sel_q      <= '0;
      default_op_q    <= MNT_NONE;
      default_sel_q   <= '0;
      ovf_write_q     <= 1'b0;
      ovf_sel_q       <= '0;
      ovf_probe_due_q <= 1'b0;
    end else begin
      node_op_q       <= node_op_d;
      node_sel_q      <= node_sel_d;
      root_op_q       <= root_op_d;
      root_sel_q      <= root_sel_d;
      default_op_q    <= default_op_d;
      default_sel_q   <= default_sel_d;
      ovf_write_q     <= ovf_write_d;
      ovf_sel_q       <= ovf_sel_d;
      ovf_probe_due_q <= ovf_probe_due_d;
    end
  end

  always_ff @(posedge clk) begin
    node_addr_q      <= node_addr_d;
    root_family_q    <= root_family_d;
    root_vrf_q       <= root_vrf_d;
    default_family_q <= default_family_d;
    default_vrf_q    <= default_vrf_d;
    ovf_index_q      <= ovf_index_d;
  end

  // PORT DATA
  // Each port group takes its word from the held operations through a
  // registered one-hot select. An empty select gives the all-zero init word.
  hem_node_t      [1:0] node_data;
  hem_root_t            root_data;
  hem_default_t         default_data;
  hem_ovf_entry_t       ovf_data;

  always_comb begin
    node_data    = '0;
    root_data    = '0;
    default_data = '0;
    ovf_data     = '0;
    for (int unsigned entry = 0; entry < FLIGHTS; entry++) begin
      for (int unsigned i = 0; i < OPS; i++) begin
        for (int unsigned family = 0; family < 2; family++) begin
          node_data[family] |= held_q[entry][i].node & {NODE_W{node_sel_q[family][entry*OPS+i]}};
        end
        root_data |= held_q[entry][i].root & {$bits(hem_root_t) {root_sel_q[entry*OPS+i]}};
        default_data |= held_q[entry][i].dflt & {$bits(hem_default_t) {default_sel_q[entry*OPS+i]}};
        ovf_data |= held_q[entry][i].ovf & {$bits(hem_ovf_entry_t) {ovf_sel_q[entry*OPS+i]}};
      end
    end
  end

  always_comb begin
    for (int unsigned family = 0; family < 2; family++) begin
      for (int unsigned stage = 0; stage < MAX_STAGES; stage++) begin
        mnt_node_o[family][stage] = '{
            op: node_op_q[family][stage],
            addr: node_addr_q[family],
            node: node_data[family]
        };
      end
    end
    mnt_root_o = '{op: root_op_q, family: root_family_q, vrf: root_vrf_q, root: root_data};
    mnt_default_o = '{
        op: default_op_q,
        family: default_family_q,
        vrf: default_vrf_q,
        dflt: default_data
    };
    mnt_ovf_o = '{write: ovf_write_q, index: ovf_index_q, entry: ovf_data};
    ovf_probe_o = held_ovf_probe_q;
    ovf_probe_o.valid = ovf_probe_due_q;
  end

  // ASSERTIONS
  // The reset in the checks below looks like a synchronous use of rst_n to lint.
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  // One source per port group and cycle.
  always @(posedge clk) begin
    if (rst_n && !init_run_i) begin
      if ($countones(
              root_sel_d
          ) > 1 || $countones(
              default_sel_d
          ) > 1 || $countones(
              ovf_sel_d
          ) > 1 || $countones(
              node_sel_d[0]
          ) > 1 || $countones(
              node_sel_d[1]
          ) > 1) begin
        $error("hem_maint_ports: two wave operations on one port in one cycle");
      end
    end
  end
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
