# =============================================================================
# sta.mk : placed-wire timing run of a synthesized netlist
# =============================================================================

STA_NETLIST_DIR ?= $(SYNTH_DIR)
STA_DIR         ?= $(STA_NETLIST_DIR)/sta
STA_THREADS     ?= 4
STA_UTILIZATION ?= 40
STA_DENSITY     ?= 0.60
STA_OVERFLOW    ?= 0.20
STA_MAX_WIRE    ?= 150

ASAP7_DIR       ?= $(FLOW_HOME)/platforms/asap7

# Same slow-corner cells and macro models as synthesis, in the same order
STA_LIBS        = $(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS)
STA_LEFS        = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                  $(foreach macro,$(SYNTH_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

STA_STAGES     := placed repaired
STA_REPORTS    := $(foreach stage,$(STA_STAGES),$(stage).rpt $(stage).txt $(stage)_failing.rpt)

.PHONY: sta

sta:
	@test -s $(STA_NETLIST_DIR)/$(SYNTH_TOP).v || { echo "sta: no netlist in $(STA_NETLIST_DIR), run make synth"; exit 1; }
	@mkdir -p $(STA_DIR)
	@rm -f $(addprefix $(STA_DIR)/,$(STA_REPORTS)) $(STA_DIR)/summary.txt $(STA_DIR)/sta.log
	@echo "placed-wire timing of $(STA_NETLIST_DIR)/$(SYNTH_TOP).v into $(STA_DIR)"
	@STA_NETLIST=$(STA_NETLIST_DIR)/$(SYNTH_TOP).v STA_TOP=$(SYNTH_TOP) STA_SDC=$(SYNTH_SDC) \
	  STA_OUT=$(STA_DIR) STA_THREADS=$(STA_THREADS) STA_UTILIZATION=$(STA_UTILIZATION) \
	  STA_DENSITY=$(STA_DENSITY) STA_OVERFLOW=$(STA_OVERFLOW) STA_MAX_WIRE=$(STA_MAX_WIRE) \
	  STA_RC=$(ASAP7_DIR)/setRC.tcl STA_SITE=asap7sc7p5t STA_PIN_LAYERS="M4 M5" STA_MACRO_HALO=2 \
	  STA_LEFS="$(STA_LEFS)" STA_LIBS="$(STA_LIBS)" STA_DONT_USE="$(SYNTH_DONT_USE)" \
	  laypnr -exit syn/sta.tcl > $(STA_DIR)/sta.log 2>&1 || { tail -n 30 $(STA_DIR)/sta.log; exit 1; }
	@for report in $(addprefix $(STA_DIR)/,$(filter-out %_failing.rpt,$(STA_REPORTS))); do \
	  test -s $$report || { echo "timing result $$report is missing or empty"; exit 1; }; \
	done
	@for report in $(addprefix $(STA_DIR)/,$(filter %_failing.rpt,$(STA_REPORTS))); do \
	  test -f $$report || { echo "timing result $$report is missing"; exit 1; }; \
	done
	@for stage in $(STA_STAGES); do \
	  grep -q 'slack' $(STA_DIR)/$$stage.rpt || { echo "no timed path in $(STA_DIR)/$$stage.rpt"; exit 1; }; \
	  for key in 'worst slack' 'total negative slack' 'failing endpoints' 'poison group slack'; do \
	    grep -Eq "^$$key +-?[0-9]" $(STA_DIR)/$$stage.txt || { echo "no '$$key' figure in $(STA_DIR)/$$stage.txt"; exit 1; }; \
	  done; \
	done
	@cat $(STA_DIR)/repaired.txt $(STA_DIR)/placed.txt > $(STA_DIR)/summary.txt
	@cat $(STA_DIR)/summary.txt
