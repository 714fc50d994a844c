rtl/pkg/hem_pkg.sv
rtl/update/hem_scrub.sv
dv/unit/scrub/tb_scrub.sv
