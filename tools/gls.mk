# =============================================================================
# gls.mk : Poppy runs of the synthesized reduced-size netlist
# =============================================================================

GLS_DIR      ?= $(FLOW_BUILD)/gls
GLS_NETLIST  ?= $(PNR_SYNTH)/$(SYNTH_TOP).v
GLS_SEED     ?= 11
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# Testbench of each top
ifeq ($(FLOW_TOP),bh_dvm)
  GLS_OPTIONS   ?= +TEST=rand +OPS=40 +CHURN_PCT=5 +RESP_ERR_PCT=2
  GLS_RAND_TOP   = tb_dvm
  GLS_RAND_ARGS  = $(FLOW_REDUCED) $(GLS_OPTIONS)
  GLS_RESET_F    = dv/gls/dvm_reset.f
  GLS_RESET_TOP  = bh_gls_dvm_reset_tb
else
  GLS_OPTIONS   ?= +TEST=rand +TXNS=300 +DISJOINT_LINES=160 +SF_CHECK=0
  GLS_RAND_TOP   = tb
  GLS_RAND_ARGS  = -GREDUCED=1 $(GLS_OPTIONS)
  GLS_RESET_F    = dv/gls/reset.f
  GLS_RESET_TOP  = bh_gls_reset_tb
endif

.PHONY: gls gls-files gls-rand gls-reset

gls: gls-reset gls-rand

# The netlist has no parameters, so those of the reduced size are added for
# the testbench's overrides. The testbench's file list loses the RTL and what
# needs the design's hierarchy: the unit checkers and the slice's filter peek.
gls-files:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth-reduced"; exit 1; }
	@test -n "$(GLS_CELLS)" -a -d $(GLS_CELL_DIR) || { echo "gls: no cell models in $(GLS_CELL_DIR)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@awk -v params='$(FLOW_REDUCED)' ' \
	  /^module $(SYNTH_TOP)[ (]/ { header = 1 } \
	  { print } \
	  header && /\);/ { \
	    count = split(params, words, " "); \
	    for (i = 1; i <= count; i++) { sub(/^-G/, "", words[i]); split(words[i], pair, "="); \
	      printf "  parameter int %s = %s;\n", pair[1], pair[2]; added++ } \
	    header = 0 } \
	  END { if (added == 0) exit 1 }' $(GLS_NETLIST) > $(GLS_DIR)/netlist.v \
	  || { echo "gls: no module $(SYNTH_TOP) in $(GLS_NETLIST)"; exit 1; }
ifeq ($(FLOW_TOP),bh_dvm)
	@{ bash tools/gls_list.sh dv/dvm/tb.f $(FLOW_F) && \
	   printf '%s\n' $(GLS_DIR)/netlist.v $(GLS_CELLS); } > $(GLS_DIR)/tb.f \
	  || { echo "gls: no gate-level list from dv/dvm/tb.f"; exit 1; }
else
	@grep -q '^-f rtl/bh_hnf.f$$' dv/tb/tb.f || { echo "gls: dv/tb/tb.f does not read rtl/bh_hnf.f"; exit 1; }
	@{ echo +define+BH_TB_NO_SF_PEEK; \
	   sed -e 's|^-f rtl/bh_hnf.f$$|-f rtl/common.f|' -e '\|^-f rtl/chk.f$$|d' -e '\|^-f dv/models/sf_peek.f$$|d' dv/tb/tb.f; \
	   printf '%s\n' $(GLS_DIR)/netlist.v $(GLS_CELLS); } > $(GLS_DIR)/tb.f
endif
	@{ cat $(GLS_RESET_F); printf '%s\n' $(GLS_DIR)/netlist.v $(GLS_CELLS); } > $(GLS_DIR)/reset.f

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
	$(call GLS_RUN,reset_from_x,$(GLS_DIR)/reset.f,$(GLS_RESET_TOP),)

gls-rand: gls-files
	$(call GLS_RUN,rand_reduced,$(GLS_DIR)/tb.f,$(GLS_RAND_TOP),$(GLS_RAND_ARGS))
