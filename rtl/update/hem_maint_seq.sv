// Maintenance sequencer: init writes and the waves of the reserved slot.
module hem_maint_seq
  import hem_pkg::*;
#(
    parameter hem_cfg_t CFG = HEM_CFG_FULL,
    localparam int unsigned SLOT_W = $clog2(CFG.frame_len)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [SLOT_W-1:0]                   slot_i,
    output logic                                init_done_o,
    input  logic                                wave_valid_i,
    output logic                                wave_ready_o,
    input  hem_wave_t                           wave_i,
    output logic                                wave_done_o,
    output hem_probe_t [1:0]                    probe_o,
    output hem_mnt_root_t                       mnt_root_o,
    output hem_mnt_default_t                    mnt_default_o,
    output hem_mnt_node_t [1:0][MAX_STAGES-1:0] mnt_node_o,
    output hem_mnt_ovf_t                        mnt_ovf_o,
    output hem_ovf_probe_t                      ovf_probe_o
);
endmodule
