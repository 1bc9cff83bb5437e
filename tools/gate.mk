# ============================================================================
# gate.mk
# Netlist simulation of the full-size synthesis in Poppy
# ============================================================================

GATE_DIR      ?= build/gate
GATE_NETLIST  ?= $(SYNTH_DIR)/bqt_top.v
GATE_TEST     ?= smoke
GATE_SEED     ?= 1
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# RVT cell models of the platform; timing is left out, so -nospecify
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v

.PHONY: gate

# The netlist's modules are renamed to bqt_gate_*, so that it runs beside the RTL
gate:
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory synth
	@mkdir -p $(GATE_DIR)
	@grep -o '^module bqt_[a-z_]*' $(GATE_NETLIST) | sed 's/^module bqt_\(.*\)/s\/\\<bqt_\1\\>\/bqt_gate_\1\/g/' \
	    > $(GATE_DIR)/rename.sed
	@sed -f $(GATE_DIR)/rename.sed $(GATE_NETLIST) > $(GATE_DIR)/bqt_gate_top.v
	@echo "gate: $(GATE_TEST) on the netlist beside the RTL, log in $(GATE_DIR)/gate_$(GATE_TEST).log"
	@if $(SIM) -F rtl/bqt_top.f -F dv/macros/macros.f -F dv/tb/bqt_tb.f \
	    dv/gate/bqt_tb_gate.sv $(GATE_DIR)/bqt_gate_top.v $(foreach cell,$(GATE_CELLS),-v $(cell)) \
	    -nospecify $(MODEL_C) --top bqt_tb --seed $(GATE_SEED) \
	    --two-state=random:$(GATE_SEED) --two-state-module bqt_top +TEST=$(GATE_TEST) \
	    > $(GATE_DIR)/gate_$(GATE_TEST).log 2>&1 \
	    && grep -q PASSED $(GATE_DIR)/gate_$(GATE_TEST).log \
	    && grep -q "gate: netlist equal to the RTL" $(GATE_DIR)/gate_$(GATE_TEST).log; then \
	  echo "gate: pass"; grep "^gate:" $(GATE_DIR)/gate_$(GATE_TEST).log; \
	else \
	  echo "gate: fail"; grep -e "^gate:" -e rror $(GATE_DIR)/gate_$(GATE_TEST).log | head -20; exit 1; \
	fi

# ============================================================================
# Reset exit at the layout configuration
# ============================================================================

GATE_SMALL_DIR  ?= $(GATE_DIR)/small
GATE_SMALL_CFG  := $(shell sed -n 's/^BQT_LAYOUT_CFG *= *//p' syn/pnr/config.mk)
GATE_SEQ_LIBS    = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

.PHONY: gate-reset

gate-reset:
	@test -n "$(GATE_SMALL_CFG)" || { echo "gate-reset: no layout configuration in syn/pnr/config.mk"; exit 1; }
	@mkdir -p $(GATE_SMALL_DIR)
	@echo "gate-reset: synthesis of the top at the layout configuration"
	@$(SYN) --top bqt_top $(foreach lib,$(GATE_SEQ_LIBS),--lib $(lib)) \
	    $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') --threads $(PNR_SYNTH_CORES) \
	    --sdc $(SYNTH_SDC) --same-polarity -G "CFG=$(GATE_SMALL_CFG)" \
	    -o $(GATE_SMALL_DIR)/bqt_top.v -F rtl/bqt_top.f > $(GATE_SMALL_DIR)/synth.log 2>&1 \
	    || { tail -20 $(GATE_SMALL_DIR)/synth.log; exit 1; }
	@grep -o '^module bqt_[a-z_]*' $(GATE_SMALL_DIR)/bqt_top.v \
	    | sed 's/^module bqt_\(.*\)/s\/\\<bqt_\1\\>\/bqt_gate_\1\/g/' > $(GATE_SMALL_DIR)/rename.sed
	@sed -f $(GATE_SMALL_DIR)/rename.sed $(GATE_SMALL_DIR)/bqt_top.v > $(GATE_SMALL_DIR)/bqt_gate_top.v
	@echo "gate-reset: netlist from unknown state, log in $(GATE_SMALL_DIR)/reset.log"
	@if $(SIM) rtl/common/bqt_pkg.sv -F dv/macros/macros.f dv/gate/bqt_gate_reset_tb.sv \
	    $(GATE_SMALL_DIR)/bqt_gate_top.v $(foreach cell,$(GATE_CELLS),-v $(cell)) -nospecify \
	    --top bqt_gate_reset_tb -G "CFG=$(GATE_SMALL_CFG)" --seed $(GATE_SEED) \
	    > $(GATE_SMALL_DIR)/reset.log 2>&1 && grep -q PASSED $(GATE_SMALL_DIR)/reset.log; then \
	  echo "gate-reset: pass"; grep "^reset:" $(GATE_SMALL_DIR)/reset.log; \
	else \
	  echo "gate-reset: fail"; grep -e "^reset:" -e rror $(GATE_SMALL_DIR)/reset.log | head -20; exit 1; \
	fi
