# =============================================================================
# gls.mk : Poppy runs of the synthesized reduced-size netlist
# =============================================================================

GLS_DIR      ?= $(BUILD)/gls
GLS_NETLIST  ?= $(PNR_SYNTH)/bh_hnf.v
GLS_SEED     ?= 11
GLS_OPTIONS  ?= +TEST=rand +TXNS=300 +DISJOINT_LINES=160 +SF_CHECK=0
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

.PHONY: gls gls-files gls-rand gls-reset

gls: gls-reset gls-rand

# The netlist has no parameters, so those of the reduced size are added for
# the testbench's overrides. The testbench's file list loses the RTL, the
# unit checkers and the filter peek, which need the design's hierarchy.
gls-files:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth-reduced"; exit 1; }
	@test -n "$(GLS_CELLS)" -a -d $(GLS_CELL_DIR) || { echo "gls: no cell models in $(GLS_CELL_DIR)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@awk -v params='$(REDUCED_PARAMS)' ' \
	  /^module $(SYNTH_TOP)[ (]/ { header = 1 } \
	  { print } \
	  header && /\);/ { \
	    count = split(params, words, " "); \
	    for (i = 1; i <= count; i++) { sub(/^-G/, "", words[i]); split(words[i], pair, "="); \
	      printf "  parameter int %s = %s;\n", pair[1], pair[2]; added++ } \
	    header = 0 } \
	  END { if (added == 0) exit 1 }' $(GLS_NETLIST) > $(GLS_DIR)/netlist.v \
	  || { echo "gls: no module $(SYNTH_TOP) in $(GLS_NETLIST)"; exit 1; }
	@grep -q '^-f rtl/bh_hnf.f$$' dv/tb/tb.f || { echo "gls: dv/tb/tb.f does not read rtl/bh_hnf.f"; exit 1; }
	@{ echo +define+BH_TB_NO_SF_PEEK; \
	   sed -e 's|^-f rtl/bh_hnf.f$$|-f rtl/common.f|' -e '\|^-f rtl/chk.f$$|d' -e '\|^-f dv/models/sf_peek.f$$|d' dv/tb/tb.f; \
	   printf '%s\n' $(GLS_DIR)/netlist.v $(GLS_CELLS); } > $(GLS_DIR)/tb.f
	@{ cat dv/gls/reset.f; printf '%s\n' $(GLS_DIR)/netlist.v $(GLS_CELLS); } > $(GLS_DIR)/reset.f

# $(1) name, $(2) file list, $(3) top, $(4) options
define GLS_RUN
	@echo "gate-level run $(1)"
	@$(SIM) -f $(2) --top $(3) --seed $(GLS_SEED) -nospecify $(4) > $(GLS_DIR)/$(1).log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q 'TEST PASSED' $(GLS_DIR)/$(1).log; then \
	    tail -n 30 $(GLS_DIR)/$(1).log; echo "gls: $(1) failed (exit $$status)"; exit 1; \
	  fi
	@echo "gls: $(1) passed"
endef

gls-reset: gls-files
	$(call GLS_RUN,reset_from_x,$(GLS_DIR)/reset.f,bh_gls_reset_tb,)

gls-rand: gls-files
	$(call GLS_RUN,rand_reduced,$(GLS_DIR)/tb.f,tb,-GREDUCED=1 $(GLS_OPTIONS))
