-f rtl/bh_hnf.f
-f dv/models/models.f
-f rtl/chk.f
dv/unit/link/bh_link_tb_src.sv
dv/unit/link/bh_hnf_glitch_tb.sv
