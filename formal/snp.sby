# =============================================================================
# snp.sby : snoop engine summaries, counts, completion and error counts
# =============================================================================
# Three RN-Fs, so that one job can take three answers in one cycle (both RSP
# channels and RXDAT), and two response contexts (IDX_W 1). Bounded at 14
# cycles, because PDR did not close on the context and queue state. With four
# contexts the same check reached only 8 cycles in the time a run may take.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top bh_fv_snp -G NUM_RNF=3 -G IDX_W=1 bh_pkg.sv bh_snp_if.sv bh_snp_chan_if.sv bh_rsp_chan_if.sv bh_dat_chan_if.sv bh_err_if.sv bh_snp_engine.sv bh_fv_snp.sv
prep -top bh_fv_snp
flatten
memory_map
opt -fast

[files]
rtl/pkg/bh_pkg.sv
rtl/intf/bh_snp_if.sv
rtl/intf/bh_snp_chan_if.sv
rtl/intf/bh_rsp_chan_if.sv
rtl/intf/bh_dat_chan_if.sv
rtl/intf/bh_err_if.sv
rtl/snp/bh_snp_engine.sv
formal/bh_fv_snp.sv
