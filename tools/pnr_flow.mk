# ============================================================================
# pnr_flow.mk
# gatesyn step read beside the flow's Makefile
# ============================================================================

# Read as a second makefile after $(FLOW_HOME)/Makefile, so that gatesyn
# --orfs sees every variable of the flow and of the design's config.mk.

BQT_NETLIST_DIR ?= $(WORK_HOME)/netlist/$(DESIGN_NICKNAME)

# A unit's own settings file, where it has one, reads the common one first
BQT_SYNTH_TCL = $(firstword $(wildcard $(BQT_TOOLS)/pnr_synth_$(BQT_UNIT).tcl) $(BQT_TOOLS)/pnr_synth.tcl)

.PHONY: bqt-netlist
bqt-netlist:
	@rm -rf $(BQT_NETLIST_DIR)
	@mkdir -p $(BQT_NETLIST_DIR)/results $(BQT_NETLIST_DIR)/reports $(BQT_NETLIST_DIR)/stages
	RESULTS_DIR=$(abspath $(BQT_NETLIST_DIR)/results) \
	REPORTS_DIR=$(abspath $(BQT_NETLIST_DIR)/reports) \
	SYNTH_GATESYN_TCL=$(BQT_SYNTH_TCL) \
	NUM_CORES=$(BQT_SYNTH_CORES) \
	gatesyn --orfs -o $(abspath $(BQT_NETLIST_DIR))/$(DESIGN_NAME).v \
	    -stages $(abspath $(BQT_NETLIST_DIR))/stages \
	    > $(BQT_NETLIST_DIR)/synth.log 2>&1

# Flat reference of the unit, whose content keys the layout
.PHONY: bqt-design
bqt-design:
	@mkdir -p $(dir $(BQT_DESIGN))
	@gatesyn ref --top $(DESIGN_NAME) -G "$(BQT_PARAMETER)" $(foreach lib,$(ADDITIONAL_LIBS),--lib $(lib)) \
	    -o $(BQT_DESIGN) $(VERILOG_FILES) > $(BQT_DESIGN).log 2>&1 || { cat $(BQT_DESIGN).log; exit 1; }

# Corner timing and wiring of the finished layout, read by laypnr
.PHONY: bqt-signoff
bqt-signoff:
	BQT_SIGNOFF=$(abspath $(REPORTS_DIR))/bqt_signoff.rpt \
	$(OPENROAD_EXE) -exit $(BQT_ROOT)/syn/pnr/signoff.tcl > $(LOG_DIR)/bqt_signoff.log 2>&1

# ============================================================================
# Equivalence of the routed netlist with its RTL
# ============================================================================

# The proof takes two steps, each in a folder of its own. The routed netlist
# is compared with the synthesized one register by register, since layout
# moves no register. The synthesized netlist is then compared with the RTL
# from the reset, with the synthesis stages as hints, which describe that
# netlist and not the routed one. Units hold registers without a reset, so
# the designs differ from some power-up states, hence mode reset there.
# eqcheck refuses inputs in its own folder, so they lie one folder below.
# The control rule, which looks for new pulses at the clock crossings of the
# register unit, holds in the first step. In the second it finds no partner
# of its own for registers of the bridge's held request (held_q) and gives
# no answer, also with the registers paired, so it is off there.
BQT_EQUIV_DIR     ?= $(WORK_HOME)/equiv/$(DESIGN_NICKNAME)
BQT_EQUIV_BUDGET  ?= 3600
BQT_EQUIV_THREADS ?= 2

# Keys of the second step for some units. Every unknown value of the
# reference is held to the RTL (golden_x free), since no unit reads past the
# end of an array (SV-276 in the reference log). Under unset_registers
# coupled, registers without a reset (flop RAM rows and read data) that pair
# power up alike in both designs. The dequeue unit and the scheduler need
# it, each with its own synthesis settings that keep every such register.
BQT_EQUIV_COUPLED   ?= deq sched
BQT_UNSET            = $(if $(filter $(BQT_UNIT),$(BQT_EQUIV_COUPLED)),coupled)

BQT_PARAMETER     = $(word 1,$(VERILOG_TOP_PARAMS))=$(word 2,$(VERILOG_TOP_PARAMS))
BQT_FINAL         = $(RESULTS_DIR)/6_final.v
BQT_SYNTH_NET     = $(BQT_NETLIST_DIR)/$(DESIGN_NAME).v
BQT_COMMA        := ,
BQT_HAS_PCLK      = $(shell grep -q '^ *input pclk;' $(BQT_FINAL) && echo yes)
BQT_CLOCKS        = 'clk'$(if $(BQT_HAS_PCLK),$(BQT_COMMA) 'pclk')
BQT_LIBERTY       = $(foreach lib,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),'$(lib)',)

# Lines that both jobs share, as shell commands
BQT_JOB_COMMON = \
    echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
    echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
    echo "liberty_files: [$(BQT_LIBERTY) ]" | sed 's/, \]/]/'; \
    echo "clock: [$(BQT_CLOCKS)]"; \
    echo "budget_wall_s: $(BQT_EQUIV_BUDGET)"; \
    echo "threads: $(BQT_EQUIV_THREADS)"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'eqcheck.log'"

# Runs the job of one folder, keeping its exit code and verdict
BQT_JOB_RUN = eqcheck --config job.yaml > run.log 2>&1; \
    echo $$? > exit_code; grep Verdict run.log | tail -1 > verdict.txt

.PHONY: bqt-equiv
bqt-equiv:
	@rm -rf $(BQT_EQUIV_DIR)
	@mkdir -p $(BQT_EQUIV_DIR)/layout/in $(BQT_EQUIV_DIR)/synthesis/in

	@cp $(BQT_SYNTH_NET) $(BQT_EQUIV_DIR)/layout/in/synth.v
	@cp $(BQT_FINAL) $(BQT_EQUIV_DIR)/layout/in/net.v
	@{ echo "input_paths: ['in/synth.v', 'in/net.v']"; \
	   echo "registers: paired"; \
	   $(BQT_JOB_COMMON); \
	 } > $(BQT_EQUIV_DIR)/layout/job.yaml
	cd $(BQT_EQUIV_DIR)/layout && $(BQT_JOB_RUN)

	@cp $(BQT_SYNTH_NET) $(BQT_EQUIV_DIR)/synthesis/in/net.v
	gatesyn ref --top $(DESIGN_NAME) -G "$(BQT_PARAMETER)" $(foreach lib,$(ADDITIONAL_LIBS),--lib $(lib)) \
	    --findings $(BQT_EQUIV_DIR)/synthesis/in/ref.found -o $(BQT_EQUIV_DIR)/synthesis/in/ref.v \
	    $(VERILOG_FILES) > $(BQT_EQUIV_DIR)/synthesis/ref.log 2>&1
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "mode: reset"; \
	   $(if $(BQT_HAS_PCLK),echo "control_rule: off";) \
	   echo "reset: {rst_n: 0$(if $(BQT_HAS_PCLK),$(BQT_COMMA) presetn: 0)}"; \
	   echo "reset_cycles: 4"; \
	   echo "golden_x: free"; \
	   $(if $(BQT_UNSET),echo "unset_registers: $(BQT_UNSET)";) \
	   echo "coarse_cells: true"; \
	   echo "hints: ['$(abspath $(BQT_NETLIST_DIR))/stages']"; \
	   $(BQT_JOB_COMMON); \
	 } > $(BQT_EQUIV_DIR)/synthesis/job.yaml
	cd $(BQT_EQUIV_DIR)/synthesis && $(BQT_JOB_RUN)

	@cd $(BQT_EQUIV_DIR) && \
	  { echo "layout: $$(cat layout/verdict.txt)"; echo "synthesis: $$(cat synthesis/verdict.txt)"; } > verdict.txt; \
	  code=$$(cat layout/exit_code); [ "$$code" = 0 ] && code=$$(cat synthesis/exit_code); \
	  echo $$code > exit_code; exit $$code
