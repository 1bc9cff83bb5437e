# ============================================================================
# gate.mk
# Netlist simulation of the full-size synthesis in Poppy
# ============================================================================

GATE_DIR      ?= build/gate
GATE_SYNTH    ?= $(GATE_DIR)/synth
GATE_TEST     ?= smoke_1
GATE_SEED     ?= 1
GATE_THREADS  ?= 2
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# RVT cell models of the platform; timing is left out, so -nospecify
GATE_CELLS   = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_NETLIST = $(GATE_SYNTH)/bqt_top.v
GATE_RTL     = $(shell sed -n 's|^\([a-z].*\.sv\)$$|rtl/\1|p' rtl/bqt_top.f)

# The netlist runs in four states from unknown values, with the cell models
# and the macro models of the testbench
GATE_SIM = $(SIM) --build-threads $(GATE_THREADS) --threads $(GATE_THREADS) \
    rtl/common/bqt_pkg.sv -F dv/macros/macros.f $(foreach cell,$(GATE_CELLS),-v $(cell)) -nospecify

.PHONY: gate gate-reset

# ============================================================================
# Netlist
# ============================================================================

# The synthesis of the make target synth, in a folder of its own so that a
# unit run of synth leaves it alone. Its modules are renamed to bqt_gate_*.
$(GATE_NETLIST): $(GATE_RTL) rtl/bqt_top.f $(SYNTH_SDC)
	@test -d $(GATE_CELL_DIR) || { echo "gate: no cell models in '$(GATE_CELL_DIR)', set FLOW_HOME"; exit 1; }
	@$(MAKE) --no-print-directory synth SYNTH_TOP=bqt_top SYNTH_DIR=$(@D) SYNTH_THREADS=$(GATE_THREADS)

$(GATE_DIR)/bqt_gate_top.v: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@grep -o '^module bqt_[a-z_]*' $< | sed 's/^module bqt_\(.*\)/s\/\\<bqt_\1\\>\/bqt_gate_\1\/g/' \
	    > $(GATE_DIR)/rename.sed
	@sed -f $(GATE_DIR)/rename.sed $< > $@.tmp && mv $@.tmp $@

$(GATE_DIR)/bqt_gate_stat_taps.svh: $(GATE_DIR)/bqt_gate_top.v dv/gate/stat_taps.py
	@$(PYTHON) dv/gate/stat_taps.py --netlist $< --module bqt_gate_regs --out $@

# ============================================================================
# Top-level test on the netlist
# ============================================================================

# GATE_TEST names a top-level test of the Makefile (smoke_1 for top_smoke_1)
gate: $(GATE_DIR)/bqt_gate_top.v $(GATE_DIR)/bqt_gate_stat_taps.svh
	@test -n "$(TOP_$(GATE_TEST))" || { echo "gate: no top-level test $(GATE_TEST)"; exit 1; }
	@echo "gate: top_$(GATE_TEST) on the netlist, log in $(GATE_DIR)/top_$(GATE_TEST).log"
	@if $(PYTHON) dv/gate/run_measured.py --name "gate: top_$(GATE_TEST)" --log $(GATE_DIR)/top_$(GATE_TEST).log -- \
	    $(GATE_SIM) -F dv/tb/bqt_tb.f +incdir+$(GATE_DIR) dv/gate/bqt_top_netlist.sv \
	    $(GATE_DIR)/bqt_gate_top.v $(MODEL_C) --top bqt_tb --seed $(word 2,$(TOP_$(GATE_TEST))) \
	    +TEST=$(word 1,$(TOP_$(GATE_TEST))) $(wordlist 3,9,$(TOP_$(GATE_TEST))) \
	    && grep -q PASSED $(GATE_DIR)/top_$(GATE_TEST).log; then \
	  echo "gate: pass"; \
	else \
	  echo "gate: fail"; grep -E -e "$(SIM_FAIL_LINE)" -e "^gate:" $(GATE_DIR)/top_$(GATE_TEST).log | head -20; exit 1; \
	fi

# ============================================================================
# Reset exit from unknown state
# ============================================================================

gate-reset: $(GATE_DIR)/bqt_gate_top.v
	@echo "gate-reset: netlist from unknown state, log in $(GATE_DIR)/reset.log"
	@if $(PYTHON) dv/gate/run_measured.py --name "gate-reset" --log $(GATE_DIR)/reset.log -- \
	    $(GATE_SIM) dv/gate/bqt_gate_reset_tb.sv $(GATE_DIR)/bqt_gate_top.v \
	    --top bqt_gate_reset_tb --seed $(GATE_SEED) \
	    && grep -q PASSED $(GATE_DIR)/reset.log; then \
	  echo "gate-reset: pass"; grep "^reset:" $(GATE_DIR)/reset.log; \
	else \
	  echo "gate-reset: fail"; grep -E "$(SIM_FAIL_LINE)" $(GATE_DIR)/reset.log | head -20; \
	  grep "^reset:" $(GATE_DIR)/reset.log; exit 1; \
	fi
