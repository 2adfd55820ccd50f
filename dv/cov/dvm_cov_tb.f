-f dv/dvm/tb.f
dv/cov/bh_dvm_cov_points.sv
dv/cov/bh_dvm_cov_bind.sv
