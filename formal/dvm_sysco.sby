# =============================================================================
# dvm_sysco.sby : DVM domain handshakes and owed answers
# =============================================================================
# DVM_ENTRIES 2 (three snoop contexts). NodeIDs 0 to 2 have a SYSCOREQ and a
# strap bit, NodeID 3 only requests, and NodeIDs 4 to 127 are tied off.
# Sequential signal correspondence runs before PDR and removes the latches
# that reset holds constant. Plain PDR took six and a half minutes.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_slang --top bh_fv_dvm_domain -G DVM_ENTRIES=2 -G NODES=3 bh_pkg.sv bh_dvm_pkg.sv bh_rsp_chan_if.sv bh_snp_chan_if.sv bh_dat_chan_if.sv bh_err_if.sv bh_dvm_alloc_if.sv bh_dvm_dom_if.sv bh_dvm_cfg_if.sv bh_dvm_table.sv bh_dvm_resp.sv bh_dvm_bcast.sv bh_dvm_sync.sv bh_dvm_core.sv bh_dvm_domain.sv bh_fv_dvm_domain.sv
prep -top bh_fv_dvm_domain
flatten
memory_map
opt -fast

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
rtl/dvm/bh_dvm_domain.sv
formal/bh_fv_dvm_domain.sv
