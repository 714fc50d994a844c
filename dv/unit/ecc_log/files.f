rtl/pkg/hem_pkg.sv
rtl/lookup/hem_ecc_log.sv
dv/unit/ecc_log/tb.sv
