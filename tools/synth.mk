# =============================================================================
# synth.mk : gatesyn command lines for full-size and unit synthesis
# =============================================================================

BUILD          ?= build

# =============================================================================
# Flow top
# =============================================================================
# The slice by default, the DVM node with FLOW_TOP=bh_dvm. Each top has its
# own file list, constraints, layout config, reduced size and build folders.
FLOW_TOP       ?= bh_hnf

ifeq ($(FLOW_TOP),bh_hnf)
  FLOW_F        = rtl/bh_hnf.f
  FLOW_SDC      = syn/bh_hnf.sdc
  FLOW_CONFIG   = syn/config.mk
  FLOW_NICKNAME = bh_hnf_reduced
  FLOW_BUILD    = $(BUILD)
  FLOW_REDUCED  = $(REDUCED_PARAMS)
  FLOW_MACROS   = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
                  fakeram7_64x256 fakeram7_256x256 \
                  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
else ifeq ($(FLOW_TOP),bh_dvm)
  FLOW_F        = rtl/bh_dvm.f
  FLOW_SDC      = syn/bh_dvm.sdc
  FLOW_CONFIG   = syn/dvm_config.mk
  FLOW_NICKNAME = bh_dvm_reduced
  FLOW_BUILD    = $(BUILD)/dvm
  FLOW_REDUCED  = $(DVM_REDUCED_PARAMS)
  FLOW_MACROS   =
else
  $(error FLOW_TOP is $(FLOW_TOP), which is neither bh_hnf nor bh_dvm)
endif

SYNTH_DIR      ?= $(FLOW_BUILD)/synth
SYNTH_TOP      ?= $(FLOW_TOP)
SYNTH_F        ?= $(FLOW_F)
SYNTH_PARAMS   ?=
SYNTH_SDC      ?= $(FLOW_SDC)
SYNTH_THREADS  ?= 4
SYNTH_MEM_BITS ?= 4096
SYNTH_HIER     ?= 0
SYNTH_STAGES   ?=

# =============================================================================
# ASAP7 slow corner
# =============================================================================
ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_STD_LIBS := \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Macros behind rtl/ram, read last because their Liberty counts in ns
SYNTH_MACROS   ?= $(FLOW_MACROS)
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# Same barred cells as the platform, so the router gets none of them
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Reports that a run must leave, beside the netlist and through.rpt
SYNTH_REPORTS  := results.rpt cells.rpt memories.rpt estimate.rpt paths.rpt endpoints.rpt \
                  failing.rpt summary.txt

# Unit runs also read the package, interfaces and RAM wrappers
SYNTH_UNIT_BASE := rtl/common.f rtl/ram/ram.f

# =============================================================================
# One run
# =============================================================================
# $(1) top, $(2) file lists, $(3) parameters, $(4) output folder
SYNTH_CMD = gatesyn tools/synth/synth.tcl \
	  -top '$(1)' -out '$(4)' -sdc '$(SYNTH_SDC)' \
	  -lists '$(2)' -params '$(3)' \
	  -threads '$(SYNTH_THREADS)' -mem_bits '$(SYNTH_MEM_BITS)' -hier '$(SYNTH_HIER)' \
	  -libs '$(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS)' -dont_use '$(SYNTH_DONT_USE)'

define SYNTH_RUN
	@mkdir -p $(4)
	@rm -f $(4)/*.rpt $(4)/summary.txt $(4)/synth.log
	@echo "synthesis of $(1) into $(4)"
	@$(call SYNTH_CMD,$(1),$(2),$(3),$(4)) -stages '$(SYNTH_STAGES)' \
	  > $(4)/synth.log 2>&1 || { tail -n 30 $(4)/synth.log; exit 1; }
	@for report in $(4)/$(1).v $(addprefix $(4)/,$(SYNTH_REPORTS)); do \
	  test -s $$report || { echo "synthesis result $$report is missing or empty"; exit 1; }; \
	done
	@test -f $(4)/through.rpt || { echo "synthesis result $(4)/through.rpt is missing"; exit 1; }
	@grep -q 'slack' $(4)/paths.rpt || { echo "no timed path in $(4)/paths.rpt"; exit 1; }
	@grep -q '\[FLOW-040\]' $(4)/synth.log || { echo "no layout estimate in $(4)/synth.log"; exit 1; }
	@grep '\[FLOW-040\]' $(4)/synth.log | sed 's/^Note: \[FLOW-040\] /layout estimate        /' >> $(4)/summary.txt
	@cat $(4)/summary.txt
endef

.PHONY: synth synth-unit

synth:
	$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_F),$(SYNTH_PARAMS),$(SYNTH_DIR))

synth-unit:
	@test -n "$(UNIT)" -a -n "$(UNIT_F)" || { echo "usage: make synth-unit UNIT=<module> UNIT_F=<filelist>"; exit 1; }
	$(call SYNTH_RUN,$(UNIT),$(SYNTH_UNIT_BASE) $(UNIT_F),$(UNIT_PARAMS),$(SYNTH_DIR)/$(UNIT))
