rtl/pkg/hem_pkg.sv
rtl/common/hem_reset_sync.sv
rtl/common/hem_fifo.sv
rtl/common/hem_port_open.sv
rtl/host/hem_rr_arb.sv
rtl/host/hem_ring_pkg.sv
rtl/host/hem_ring_fetch.sv
rtl/host/hem_cpl_writer.sv
rtl/host/hem_ring_engine.sv
rtl/host/hem_host_regs_pkg.sv
rtl/host/hem_host_status_regs.sv
rtl/host/hem_host_acct_regs.sv
rtl/host/hem_host_maint_regs.sv
rtl/host/hem_host_part_regs.sv
rtl/host/hem_host_regs.sv
rtl/host/hem_cmd_queue.sv
dv/unit/host/tb.sv
