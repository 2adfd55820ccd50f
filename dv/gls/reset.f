-f rtl/common.f
-f dv/models/models.f
dv/gls/bh_gls_reset_tb.sv
