# =============================================================================
# pnr.mk : reduced-size place and route under the stock flow scripts
# =============================================================================

PNR_DIR      ?= $(FLOW_BUILD)/pnr
PNR_SYNTH    ?= $(FLOW_BUILD)/synth-reduced
PNR_CONFIG   ?= $(FLOW_CONFIG)
PNR_THREADS  ?= 4
PNR_REPORTS   = $(PNR_DIR)/reports/asap7/$(FLOW_NICKNAME)/base
PNR_LOGS      = $(PNR_DIR)/logs/asap7/$(FLOW_NICKNAME)/base
PNR_RESULTS   = $(PNR_DIR)/results/asap7/$(FLOW_NICKNAME)/base

.PHONY: pnr synth-reduced pnr-layout pnr-check

# Synthesis of the reduced size feeds the flow as its netlist, with the inner
# stages that guide the equivalence check
pnr: synth-reduced
	$(MAKE) pnr-layout
	$(MAKE) pnr-check

synth-reduced:
	$(MAKE) synth SYNTH_DIR=$(PNR_SYNTH) SYNTH_PARAMS="$(FLOW_REDUCED)" SYNTH_STAGES=$(PNR_SYNTH)/stages

# Layout of the netlist already in PNR_SYNTH, from a clean folder
pnr-layout:
	@test -s $(PNR_SYNTH)/$(SYNTH_TOP).v || { echo "pnr: no netlist in $(PNR_SYNTH), run make synth-reduced"; exit 1; }
	rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	  BH_NETLIST=$(CURDIR)/$(PNR_SYNTH)/$(SYNTH_TOP).v \
	  OPENROAD_EXE=$$(command -v laypnr) \
	  NUM_CORES=$(PNR_THREADS) > flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }

# Routed, no router DRC, setup and hold met at every corner, delays on ports
pnr-check:
	@bash tools/pnr_check.sh $(PNR_REPORTS) $(PNR_LOGS) "$$(sed -n 's/^export CORNERS *= *//p' $(PNR_CONFIG))"
