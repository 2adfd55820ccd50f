# =============================================================================
# link_rx.sby : three receive channels under one LINKACTIVE pair
# =============================================================================
# Unbounded proof by PDR at DEPTH 8 (the RSP and DAT buffers). The cover task
# shows the tracked flit leaving with two flits ahead of it, a credit on every
# channel in the partner's first DEACTIVATE cycle, and STOP with one channel
# off.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top bh_fv_link_rx -G DEPTH=8 -G FLIT_W=4 bh_pkg.sv bh_link_rx.sv bh_link_rx_ctrl.sv bh_fv_link_rx.sv
prep -top bh_fv_link_rx

[files]
rtl/pkg/bh_pkg.sv
rtl/link/bh_link_rx.sv
rtl/link/bh_link_rx_ctrl.sv
formal/bh_fv_link_rx.sv
