# =============================================================================
# dvm_done.sby : DVM core Comp within COMP_MAX cycles of the payload
# =============================================================================
# DVM_ENTRIES 2, NodeIDs 0 to 2, TXSNP and TXRSP always ready, answers within
# 4 cycles of P2 and payloads within 4 cycles of DBIDResp. COMP_MAX 28 is
# the sum given in the formal README, section 6.1. Bounded at 40 cycles,
# because PDR did not close within 5 minutes and each step past 40 costs
# over a minute. The cover task reaches Comp at exactly COMP_MAX.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 34

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bh_fv_dvm_core -G DVM_ENTRIES=2 -G NODES=3 -G CHECKS=4 -G COMP_MAX=28 bh_pkg.sv bh_dvm_pkg.sv bh_rsp_chan_if.sv bh_snp_chan_if.sv bh_dat_chan_if.sv bh_err_if.sv bh_dvm_alloc_if.sv bh_dvm_dom_if.sv bh_dvm_cfg_if.sv bh_dvm_table.sv bh_dvm_resp.sv bh_dvm_bcast.sv bh_dvm_sync.sv bh_dvm_core.sv bh_fv_dvm_core.sv
prep -top bh_fv_dvm_core
flatten
memory_map
opt -fast
setundef -init -zero
opt_dff -sat
opt -full
opt_dff -sat
opt -full

[files]
rtl/pkg/bh_pkg.sv
rtl/pkg/bh_dvm_pkg.sv
rtl/intf/bh_rsp_chan_if.sv
rtl/intf/bh_snp_chan_if.sv
rtl/intf/bh_dat_chan_if.sv
rtl/intf/bh_err_if.sv
rtl/intf/bh_dvm_alloc_if.sv
rtl/intf/bh_dvm_dom_if.sv
rtl/intf/bh_dvm_cfg_if.sv
rtl/dvm/bh_dvm_table.sv
rtl/dvm/bh_dvm_resp.sv
rtl/dvm/bh_dvm_bcast.sv
rtl/dvm/bh_dvm_sync.sv
rtl/dvm/bh_dvm_core.sv
formal/bh_fv_dvm_core.sv
