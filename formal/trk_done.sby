# =============================================================================
# trk_done.sby : tracker completion bound
# =============================================================================
# TRACKERS 4, BI_ENTRIES 2, two RN-Fs, two sets of two ways, four lines.
# DONE_MAX is 2 x ENTRIES + 4 = 16 cycles. Bounded at 26 cycles, the first
# depth at which an entry that settles early can pass the bound.

[options]
mode bmc
depth 26

[engines]
abc bmc3

[script]
read_slang --top bh_fv_trk -G NUM_RNF=2 -G SF_SETS=2 -G SF_WAYS=2 -G TRACKERS=4 -G BI_ENTRIES=2 -G DONE_MAX=16 -G DBID_CHECKS=0 bh_pkg.sv bh_req_chan_if.sv bh_rsp_chan_if.sv bh_snp_chan_if.sv bh_dat_chan_if.sv bh_admit_if.sv bh_sf_if.sv bh_snp_if.sv bh_mem_if.sv bh_dat_if.sv bh_excl_if.sv bh_cfg_if.sv bh_err_if.sv bh_sf_index.sv bh_trk_pkg.sv bh_trk_first.sv bh_trk_rr_arb.sv bh_trk_rr_pick.sv bh_trk_hazard.sv bh_trk_pins.sv bh_trk_alloc.sv bh_trk_pipe.sv bh_trk_decide.sv bh_trk_resolve.sv bh_trk_wdata.sv bh_trk_table.sv bh_trk_issue.sv bh_tracker.sv bh_fv_trk.sv
prep -top bh_fv_trk
flatten
memory_map
opt -fast

[files]
rtl/pkg/bh_pkg.sv
rtl/intf/bh_req_chan_if.sv
rtl/intf/bh_rsp_chan_if.sv
rtl/intf/bh_snp_chan_if.sv
rtl/intf/bh_dat_chan_if.sv
rtl/intf/bh_admit_if.sv
rtl/intf/bh_sf_if.sv
rtl/intf/bh_snp_if.sv
rtl/intf/bh_mem_if.sv
rtl/intf/bh_dat_if.sv
rtl/intf/bh_excl_if.sv
rtl/intf/bh_cfg_if.sv
rtl/intf/bh_err_if.sv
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
