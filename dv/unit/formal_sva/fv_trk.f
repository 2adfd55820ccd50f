-f rtl/common.f
rtl/sf/bh_sf_index.sv
rtl/trk/bh_trk_pkg.sv
rtl/trk/bh_trk_first.sv
rtl/trk/bh_trk_rr_arb.sv
rtl/trk/bh_trk_rr_pick.sv
rtl/trk/bh_trk_hazard.sv
rtl/trk/bh_trk_pins.sv
rtl/trk/bh_trk_alloc.sv
rtl/trk/bh_trk_pipe.sv
rtl/trk/bh_trk_decide.sv
rtl/trk/bh_trk_resolve.sv
rtl/trk/bh_trk_wdata.sv
rtl/trk/bh_trk_table.sv
rtl/trk/bh_trk_issue.sv
rtl/trk/bh_tracker.sv
formal/bh_fv_trk.sv
dv/unit/formal_sva/bh_fv_trk_sva.sv
dv/unit/formal_sva/tb_fv_trk.sv
