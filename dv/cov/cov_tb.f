-f dv/tb/tb.f
dv/cov/bh_cov_points.sv
dv/cov/bh_cov_errors.sv
dv/cov/bh_cov_bind.sv
