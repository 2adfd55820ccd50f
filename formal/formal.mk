# =============================================================================
# formal.mk : SymbiYosys proofs of the units
# =============================================================================

FORMAL_DIR   := formal
FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_JOBS  ?= dvm_sync admit snp trk trk_done dvm_done dvm_answers dvm_dbid dvm_sysco excl link_rx link_tx rsp_arb

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

# Every task must pass: a failure, an error or an undecided proof stops make
formal: $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	TMPDIR=/tmp sby -f --prefix $(FORMAL_BUILD)/$* $(FORMAL_DIR)/$*.sby
