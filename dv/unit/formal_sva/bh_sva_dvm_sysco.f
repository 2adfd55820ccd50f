dv/unit/formal_sva/bh_sva_dvm_sync.sv
dv/unit/formal_sva/bh_sva_dvm_sysco.sv
dv/unit/formal_sva/bh_sva_dvm_sysco_bind.sv
