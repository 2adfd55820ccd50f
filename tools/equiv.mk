# =============================================================================
# equiv.mk : eqcheck of the routed reduced-size netlist against the RTL
# =============================================================================

EQUIV_DIR      ?= $(FLOW_BUILD)/equiv
EQUIV_NETLIST  ?= $(PNR_RESULTS)/6_final.v
EQUIV_STAGES   ?= $(PNR_SYNTH)/stages
EQUIV_WALL_S   ?= 3600
EQUIV_THREADS  ?= 4
EQUIV_LIBS      = $(SYNTH_STD_LIBS) $(SYNTH_MACRO_LIBS)

.PHONY: equiv

# eqcheck refuses inputs in its working folder and paths through links, so
# the job runs in the resolved folder with its inputs in in/
equiv:
	@test -s $(EQUIV_NETLIST) || { echo "equiv: no routed netlist $(EQUIV_NETLIST), run make pnr"; exit 1; }
	@test -s $(EQUIV_STAGES)/ladder.txt || { echo "equiv: no synthesis stages in $(EQUIV_STAGES), run make synth-reduced"; exit 1; }
	rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)/in/lib
	$(call SYNTH_CMD,$(SYNTH_TOP),$(SYNTH_F),$(FLOW_REDUCED),$(EQUIV_DIR)/in) \
	  -ref $(EQUIV_DIR)/in/ref.v > $(EQUIV_DIR)/ref.log 2>&1 || { tail -n 20 $(EQUIV_DIR)/ref.log; exit 1; }
	@test -s $(EQUIV_DIR)/in/ref.v || { echo "equiv: no reference written"; exit 1; }
	cp $(EQUIV_NETLIST) $(EQUIV_DIR)/in/net.v
	cp -r $(EQUIV_STAGES) $(EQUIV_DIR)/in/st
	@for lib in $(EQUIV_LIBS); do \
	  case $$lib in \
	    *.gz) gunzip -c $$lib > $(EQUIV_DIR)/in/lib/$$(basename $$lib .gz) ;; \
	    *)    cp $$lib $(EQUIV_DIR)/in/lib/ ;; \
	  esac || exit 1; \
	done
	@if grep -E '^(x|z|undriven|full_case|parallel_case) ' $(EQUIV_DIR)/in/ref.v.found > $(EQUIV_DIR)/unknowns.txt; then \
	  echo "equiv: the reference holds unknown values, which the netlist must match whatever they are:"; \
	  sed 's/^/  /' $(EQUIV_DIR)/unknowns.txt; \
	fi
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(SYNTH_TOP)'"; \
	   echo "verilog_design2_top: '$(SYNTH_TOP)'"; \
	   echo "liberty_files: [$$(ls $(EQUIV_DIR)/in/lib | sed "s|.*|'in/lib/&'|" | paste -sd, -)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/st']"; \
	   echo "threads: $(EQUIV_THREADS)"; \
	   echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; \
	 } > $(EQUIV_DIR)/job.yaml
	cd $$(realpath $(EQUIV_DIR)) && eqcheck --config job.yaml > eqcheck.out 2>&1; \
	  status=$$?; tail -n 15 eqcheck.out; \
	  case $$status in \
	    0) echo "equiv: the netlist is equal to the RTL" ;; \
	    1) echo "equiv: not equivalent"; exit 1 ;; \
	    2) echo "equiv: no answer within the budget, counted as a failure"; exit 1 ;; \
	    *) echo "equiv: eqcheck could not run (exit $$status)"; exit 1 ;; \
	  esac
