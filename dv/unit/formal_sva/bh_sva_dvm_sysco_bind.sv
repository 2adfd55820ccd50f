// =============================================================================
// bh_sva_dvm_sysco_bind.sv : DVM proof properties bound into the node
// =============================================================================

bind bh_dvm bh_sva_dvm_sysco #(
    .DVM_ENTRIES(DVM_ENTRIES)
) u_sva_sysco (
    .clk            (clk),
    .rst_n          (rst_n),
    .rn_strap       (rn_strap),
    .syscoreq       (syscoreq),
    .syscoack       (syscoack),
    .members        (dom.members),
    .connected      (dom.connected),
    .capture_valid  (u_core.capture_valid),
    .capture_ctx    (u_core.capture_ctx),
    .capture_targets(u_core.capture_targets),
    .txsnp_valid    (txsnp.valid),
    .txsnp_ready    (txsnp.ready),
    .txsnp_flit     (txsnp.flit),
    .rxrsp_valid    (rxrsp.valid),
    .rxrsp_flit     (rxrsp.flit)
);
