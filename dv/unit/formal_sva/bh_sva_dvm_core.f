rtl/pkg/bh_pkg.sv
rtl/pkg/bh_dvm_pkg.sv
rtl/intf/bh_rsp_chan_if.sv
rtl/intf/bh_snp_chan_if.sv
rtl/intf/bh_dat_chan_if.sv
rtl/intf/bh_err_if.sv
rtl/intf/bh_dvm_alloc_if.sv
rtl/intf/bh_dvm_dom_if.sv
rtl/intf/bh_dvm_cfg_if.sv
-f rtl/dvm/core.f
-f rtl/dvm/core_chk.f
formal/bh_fv_dvm_core.sv
dv/unit/formal_sva/bh_sva_dvm_core.sv
dv/unit/formal_sva/bh_sva_dvm_core_tb.sv
