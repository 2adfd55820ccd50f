-f rtl/bh_dvm.f
-f rtl/dvm/dvm_chk.f
-f dv/unit/formal_sva/bh_sva_dvm_sysco.f
-f dv/unit/formal_sva/bh_sva_dvm_core_ports.f
+incdir+dv/tb
+incdir+dv/dvm
dv/tb/bh_tb_chan_if.sv
dv/tb/bh_tb_link_if.sv
dv/tb/bh_tb_apb_if.sv
dv/dvm/bh_dvm_tb_if.sv
dv/dvm/bh_dvm_tb_pkg.sv
dv/dvm/bh_dvm_tb_top.sv
