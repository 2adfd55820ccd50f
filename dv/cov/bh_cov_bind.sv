// =============================================================================
// bh_cov_bind.sv : cover points attached to the slice
// =============================================================================

bind bh_hnf bh_cov_points #(
    .NUM_RNF (NUM_RNF),
    .SF_SETS (SF_SETS),
    .TRACKERS(TRACKERS)
) cov_points (.*);

bind bh_regs bh_cov_errors #(
    .SOURCES(6)
) cov_errors (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    ({err_data.valid, err_snp.valid, err_tracker.valid, err_admit.valid,
                err_link_mem.valid, err_link_req.valid}),
    .type_mask('{err_link_req.type_mask, err_link_mem.type_mask, err_admit.type_mask,
                 err_tracker.type_mask, err_snp.type_mask, err_data.type_mask})
);
