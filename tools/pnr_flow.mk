# ============================================================================
# pnr_flow.mk
# gatesyn step read beside the flow's Makefile
# ============================================================================

# Read as a second makefile after $(FLOW_HOME)/Makefile, so that gatesyn
# --orfs sees every variable of the flow and of the design's config.mk.

BQT_NETLIST_DIR ?= $(WORK_HOME)/netlist/$(DESIGN_NICKNAME)

.PHONY: bqt-netlist
bqt-netlist:
	@rm -rf $(BQT_NETLIST_DIR)
	@mkdir -p $(BQT_NETLIST_DIR)/results $(BQT_NETLIST_DIR)/reports $(BQT_NETLIST_DIR)/stages
	RESULTS_DIR=$(abspath $(BQT_NETLIST_DIR)/results) \
	REPORTS_DIR=$(abspath $(BQT_NETLIST_DIR)/reports) \
	SYNTH_GATESYN_TCL=$(BQT_TOOLS)/pnr_synth.tcl \
	NUM_CORES=$(BQT_SYNTH_CORES) \
	gatesyn --orfs -o $(abspath $(BQT_NETLIST_DIR))/$(DESIGN_NAME).v \
	    -stages $(abspath $(BQT_NETLIST_DIR))/stages \
	    > $(BQT_NETLIST_DIR)/synth.log 2>&1

# Corner timing and wiring of the finished layout, read by laypnr
.PHONY: bqt-signoff
bqt-signoff:
	BQT_SIGNOFF=$(abspath $(REPORTS_DIR))/bqt_signoff.rpt \
	$(OPENROAD_EXE) -exit $(BQT_ROOT)/syn/pnr/signoff.tcl > $(LOG_DIR)/bqt_signoff.log 2>&1

# ============================================================================
# Equivalence of the routed netlist with its RTL
# ============================================================================

# eqcheck refuses inputs in its own folder, so they lie one folder below.
# Units hold registers without a reset, so the designs differ from some
# power-up states: both are compared from the reset, in mode reset.
BQT_EQUIV_DIR  ?= $(WORK_HOME)/equiv/$(DESIGN_NICKNAME)
BQT_PARAMETER   = $(word 1,$(VERILOG_TOP_PARAMS))=$(word 2,$(VERILOG_TOP_PARAMS))
BQT_FINAL       = $(RESULTS_DIR)/6_final.v
BQT_COMMA      := ,
BQT_HAS_PCLK    = $(shell grep -q '^ *input pclk;' $(BQT_FINAL) && echo yes)
BQT_CLOCKS      = 'clk'$(if $(BQT_HAS_PCLK),$(BQT_COMMA) 'pclk')

.PHONY: bqt-equiv
bqt-equiv:
	@rm -rf $(BQT_EQUIV_DIR)
	@mkdir -p $(BQT_EQUIV_DIR)/in
	@cp $(BQT_FINAL) $(BQT_EQUIV_DIR)/in/net.v
	gatesyn ref --top $(DESIGN_NAME) -G "$(BQT_PARAMETER)" $(foreach lib,$(ADDITIONAL_LIBS),--lib $(lib)) \
	    --findings $(BQT_EQUIV_DIR)/in/ref.found -o $(BQT_EQUIV_DIR)/in/ref.v $(VERILOG_FILES) \
	    > $(BQT_EQUIV_DIR)/ref.log 2>&1
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	   echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	   echo "liberty_files: [$(foreach lib,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),'$(lib)',) ]" | sed 's/, \]/]/'; \
	   echo "mode: reset"; \
	   echo "reset: {rst_n: 0$(if $(BQT_HAS_PCLK),$(BQT_COMMA) presetn: 0)}"; \
	   echo "reset_cycles: 4"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: [$(BQT_CLOCKS)]"; \
	   $(if $(BQT_HAS_PCLK),echo "control_rule: off";) \
	   echo "hints: ['$(abspath $(BQT_NETLIST_DIR))/stages']"; \
	   echo "budget_wall_s: 1800"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; \
	 } > $(BQT_EQUIV_DIR)/job.yaml
	cd $(BQT_EQUIV_DIR) && eqcheck --config job.yaml > run.log 2>&1; \
	  echo $$? > exit_code; grep Verdict run.log | tail -1 > verdict.txt; exit $$(cat exit_code)
