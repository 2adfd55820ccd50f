rtl/pkg/bh_pkg.sv
-f dv/ref/ref.f
dv/unit/ref/bh_ref_early_tb.sv
