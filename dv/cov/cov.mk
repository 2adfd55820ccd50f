# =============================================================================
# cov.mk : line and branch coverage of the RTL
# =============================================================================

COV_MIN     ?= 90
COV_BUILD   ?= $(BUILD)/cov
COV_JOBS    ?= $(shell nproc)
COV_LISTS   ?= $(sort $(wildcard dv/tests/cases/*.list))
COV_WAIVERS ?= dv/cov/waivers.txt
COV_KNOWN   ?= dv/tests/known_failures.txt

# HN-F slice
COV_SELECT  ?= dv/cov/cov.list
COV_UNITS   ?= admit excl link mem ram regs sf snp trk
COV_TB_F    ?= dv/cov/cov_tb.f
COV_POINTS  ?= dv/cov/cover_waivers.txt

# DVM node
COV_DVM_BUILD  ?= $(COV_BUILD)/dvm
COV_DVM_SELECT ?= dv/cov/dvm_cov.list
COV_DVM_TB_F   ?= dv/cov/dvm_cov_tb.f
COV_DVM_POINTS ?= dv/cov/dvm_cover_waivers.txt

# The bound checkers of the DVM node are simulation-only code and are not
# counted. The link and ledger modules that the node shares with the slice
# are counted in the slice's figures.
COV_DVM_SKIP   ?= rtl/dvm/bh_dvm(_core)?_chk\.sv

.PHONY: coverage coverage-hnf coverage-dvm

coverage: coverage-hnf coverage-dvm

# -----------------------------------------------------------------------------
# HN-F slice
# -----------------------------------------------------------------------------
coverage-hnf:
	python3 dv/cov/cov_run.py --select $(COV_SELECT) --build $(COV_BUILD) --jobs $(COV_JOBS) \
	  --swap-list dv/tb/tb.f=$(COV_TB_F) --known $(COV_KNOWN) $(COV_LISTS)
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/runs/*.dat
	rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null
	python3 dv/cov/cov_report.py --title HN-F --scope rtl/ --skip 'rtl/dvm/.*' \
	  --waivers $(COV_WAIVERS) --units "$(COV_UNITS)" --min $(COV_MIN) \
	  --uncovered $(COV_BUILD)/uncovered.txt --cover-waivers $(COV_POINTS) \
	  --cover-source 'dv/cov/bh_cov_.*' --cover-list $(COV_BUILD)/cover_points.txt \
	  $(COV_BUILD)/merged.dat

# -----------------------------------------------------------------------------
# DVM node
# -----------------------------------------------------------------------------
coverage-dvm:
	python3 dv/cov/cov_run.py --select $(COV_DVM_SELECT) --build $(COV_DVM_BUILD) --jobs $(COV_JOBS) \
	  --swap-list dv/dvm/tb.f=$(COV_DVM_TB_F) --known $(COV_KNOWN) $(COV_LISTS)
	verilator_coverage --write $(COV_DVM_BUILD)/merged.dat $(COV_DVM_BUILD)/runs/*.dat
	rm -rf $(COV_DVM_BUILD)/annotate
	verilator_coverage --annotate $(COV_DVM_BUILD)/annotate --annotate-min 1 $(COV_DVM_BUILD)/merged.dat > /dev/null
	python3 dv/cov/cov_report.py --title DVM --scope rtl/dvm/ --skip '$(COV_DVM_SKIP)' \
	  --waivers $(COV_WAIVERS) --units dvm --min $(COV_MIN) \
	  --uncovered $(COV_DVM_BUILD)/uncovered.txt --cover-waivers $(COV_DVM_POINTS) \
	  --cover-source 'dv/cov/bh_dvm_cov_.*' --cover-list $(COV_DVM_BUILD)/cover_points.txt \
	  $(COV_DVM_BUILD)/merged.dat
