# =============================================================================
# Makefile : lint, test, elaboration and flow targets
# =============================================================================

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gls.mk
include tools/sta.mk
-include model/model.mk
include formal/formal.mk
include dv/cov/cov.mk
include dv/soak/soak.mk

BUILD       ?= build
RTL_F       := rtl/bh_hnf.f
DVM_F       := rtl/bh_dvm.f
MODELS_F    := dv/models/models.f
# The top-level list holds the longest runs, so it starts first
TEST_LISTS  ?= dv/tests/cases/top.list $(filter-out dv/tests/cases/top.list,$(sort $(wildcard dv/tests/cases/*.list)))
KNOWN_FAILS := dv/tests/known_failures.txt

# Shipped builds: full and reduced size
FULL_PARAMS    :=
REDUCED_PARAMS := -GNUM_RNF=8 -GSF_SETS=64 -GSF_WAYS=16 -GSF_BANKS=1 -GTRACKERS=16 -GBI_ENTRIES=4 -GDATA_LINES=32

# DVM node builds: full and reduced size
DVM_FULL_PARAMS    :=
DVM_REDUCED_PARAMS := -GDVM_ENTRIES=8

.PHONY: all lint lint-verilator lint-slang test elab clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module bh_hnf rtl/lint.vlt -f $(RTL_F) -f $(MODELS_F) $(FULL_PARAMS)
	verilator --lint-only -Wall --top-module bh_hnf rtl/lint.vlt -f $(RTL_F) -f $(MODELS_F) $(REDUCED_PARAMS)
	verilator --lint-only -Wall --top-module bh_dvm rtl/lint.vlt -f $(DVM_F) $(DVM_FULL_PARAMS)
	verilator --lint-only -Wall --top-module bh_dvm rtl/lint.vlt -f $(DVM_F) $(DVM_REDUCED_PARAMS)

lint-slang:
	slang -q --top bh_hnf -f $(RTL_F) -f $(MODELS_F) $(FULL_PARAMS)
	slang -q --top bh_hnf -f $(RTL_F) -f $(MODELS_F) $(REDUCED_PARAMS)
	slang -q --top bh_dvm -f $(DVM_F) $(DVM_FULL_PARAMS)
	slang -q --top bh_dvm -f $(DVM_F) $(DVM_REDUCED_PARAMS)

# -----------------------------------------------------------------------------
# Simulation tests
# -----------------------------------------------------------------------------
test:
	BUILD=$(BUILD)/test KNOWN=$(KNOWN_FAILS) $(REGRESS) $(TEST_LISTS)

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab:
	$(call ELAB_CMD,bh_hnf,$(RTL_F),$(FULL_PARAMS))
	$(call ELAB_CMD,bh_hnf,$(RTL_F),$(REDUCED_PARAMS))
	$(call ELAB_CMD,bh_dvm,$(DVM_F),$(DVM_FULL_PARAMS))
	$(call ELAB_CMD,bh_dvm,$(DVM_F),$(DVM_REDUCED_PARAMS))

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Mutants (deliberate test bugs, each applied to a copy of the tree)
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= link,regs,excl,admit,snp,sf,mem,ram,trk,dvm

.PHONY: build-check mutants ci

build-check:
	$(BUILD_CHECK) $(CHECK_LISTS)

mutants:
	python3 dv/mutants/mutants.py run --units "$(MUTANT_UNITS)"

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The proofs are independent jobs and run side by side, the longest first
FORMAL_PARALLEL ?= 6

ci: lint test elab coverage
	$(MAKE) -j$(FORMAL_PARALLEL) formal
	$(MAKE) mutants
