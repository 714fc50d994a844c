rtl/pkg/hem_pkg.sv
rtl/common/hem_secded_enc.sv
rtl/common/hem_secded_dec.sv
dv/unit/secded/tb_secded.sv
