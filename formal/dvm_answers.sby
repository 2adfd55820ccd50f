# =============================================================================
# dvm_answers.sby : DVM core answers conserved per context
# =============================================================================
# DVM_ENTRIES 2 (three snoop contexts), NodeIDs 0 to 2. Registers without a
# reset start at zero, so that the rows of the NodeIDs tied off fold away.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bh_fv_dvm_core -G DVM_ENTRIES=2 -G NODES=3 -G CHECKS=2 bh_pkg.sv bh_dvm_pkg.sv bh_rsp_chan_if.sv bh_snp_chan_if.sv bh_dat_chan_if.sv bh_err_if.sv bh_dvm_alloc_if.sv bh_dvm_dom_if.sv bh_dvm_cfg_if.sv bh_dvm_table.sv bh_dvm_resp.sv bh_dvm_bcast.sv bh_dvm_sync.sv bh_dvm_core.sv bh_fv_dvm_core.sv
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
