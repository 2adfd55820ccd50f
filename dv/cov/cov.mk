# =============================================================================
# cov.mk : line and branch coverage of the RTL
# =============================================================================

COV_MIN     ?= 90
COV_BUILD   ?= $(BUILD)/cov
COV_JOBS    ?= $(shell nproc)
COV_SELECT  ?= dv/cov/cov.list
COV_WAIVERS ?= dv/cov/waivers.txt
COV_LISTS   ?= $(sort $(wildcard dv/tests/cases/*.list))
COV_UNITS   ?= admit excl link mem ram regs sf snp trk
COV_TB_F    ?= dv/cov/cov_tb.f
COV_POINTS  ?= dv/cov/cover_waivers.txt

.PHONY: coverage

coverage:
	python3 dv/cov/cov_run.py --select $(COV_SELECT) --build $(COV_BUILD) --jobs $(COV_JOBS) --swap-list dv/tb/tb.f=$(COV_TB_F) \
	  --known dv/tests/known_failures.txt $(COV_LISTS)
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/runs/*.dat
	rm -rf $(COV_BUILD)/annotate
	verilator_coverage --annotate $(COV_BUILD)/annotate --annotate-min 1 $(COV_BUILD)/merged.dat > /dev/null
	python3 dv/cov/cov_report.py --waivers $(COV_WAIVERS) --units "$(COV_UNITS)" --min $(COV_MIN) --uncovered $(COV_BUILD)/uncovered.txt \
	  --cover-waivers $(COV_POINTS) --cover-list $(COV_BUILD)/cover_points.txt $(COV_BUILD)/merged.dat
