// =============================================================================
// bh_dvm_cov_bind.sv : cover points attached to the DVM node
// =============================================================================

bind bh_dvm bh_dvm_cov_points #(.DVM_ENTRIES(DVM_ENTRIES)) dvm_cov_points (.*);
