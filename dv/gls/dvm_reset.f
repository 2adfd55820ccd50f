rtl/pkg/bh_pkg.sv
rtl/pkg/bh_dvm_pkg.sv
dv/gls/bh_gls_dvm_reset_tb.sv
