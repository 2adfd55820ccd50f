-f rtl/common.f
rtl/sf/bh_sf_index.sv
-f rtl/trk/trk.f
formal/bh_fv_trk.sv
dv/unit/formal_sva/bh_fv_trk_sva.sv
dv/unit/formal_sva/tb_fv_trk.sv
