dv/unit/formal_sva/bh_sva_dvm_core_ports.sv
