# ============================================================================
# pnr.mk
# Layout target: gatesyn, then laypnr under the stock flow
# ============================================================================

PNR_CONFIG     ?= syn/pnr/config.mk
PNR_DIR        ?= build/pnr
PNR_UNITS      ?= calloc cbuf sched regs adm deq qm shp
PNR_CORES      ?= 4
PNR_SYNTH_CORES ?= 3
PNR_ROUTER     ?= $(shell command -v laypnr)

# Files whose content decides a unit's layout, beside the unit's flat reference.
# PNR_CONFIG_READS names the files that PNR_CONFIG reads beyond these, and
# PNR_EQUIV_READS those that hold settings of the equivalence step alone.
PNR_LAYOUT_INPUTS = $(PNR_CONFIG) $(PNR_CONFIG_READS) syn/pnr/constraint.sdc syn/pnr/signoff.tcl tools/pnr_synth.tcl
PNR_EQUIV_INPUTS  = $(PNR_LAYOUT_INPUTS) $(PNR_EQUIV_READS) tools/pnr_flow.mk

# Both makes run in the project root and get absolute paths. The flow's own
# make runs one step at a time, because under a parallel make it asks for
# files that a step writes before that step has run (2_1_floorplan.sdc).
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)) \
    OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES)

.PHONY: pnr
# Every unit is laid out and checked before the reports are read
pnr:
	@$(MAKE) --no-print-directory -k $(PNR_UNITS:%=$(PNR_DIR)/%.equiv) || true
	$(PYTHON) syn/pnr/check_reports.py --work $(PNR_DIR) $(PNR_UNITS)

# ============================================================================
# Content keys
# ============================================================================

# A unit is keyed by its flat reference, so an edit of a shared package that
# the unit does not use leaves its layout alone. The key is rewritten only
# when its content changes, and a checkout that only touches files redoes
# nothing.
$(PNR_DIR)/keys/%.layout: pnr-force
	@$(PNR_FLOW) -f tools/pnr_flow.mk BQT_UNIT=$* BQT_DESIGN=$(abspath $(PNR_DIR)/keys/bqt_$*.v) bqt-design
	@$(PYTHON) syn/pnr/unit_key.py --out $@ $(PNR_DIR)/keys/bqt_$*.v $(PNR_DIR)/keys/bqt_$*.v.boxes \
	    $(PNR_LAYOUT_INPUTS) $(wildcard tools/pnr_synth_$*.tcl)

# The equivalence key holds the settings alone, because the step follows the
# layout stamp. A key that depends on another forced key makes GNU make redo
# every stamp behind it even when no content changed.
$(PNR_DIR)/keys/%.equiv: pnr-force
	@$(PYTHON) syn/pnr/unit_key.py --out $@ $(PNR_EQUIV_INPUTS)

.PHONY: pnr-force
pnr-force:

# Stamps and keys are kept, though make reaches them only through patterns
.PRECIOUS: $(PNR_DIR)/%.synth $(PNR_DIR)/%.done $(PNR_DIR)/keys/%.layout $(PNR_DIR)/keys/%.equiv

# ============================================================================
# Steps of one unit
# ============================================================================

# Netlist of one unit, in build/pnr/netlist/bqt_<unit>
$(PNR_DIR)/%.synth: $(PNR_DIR)/keys/%.layout
	@mkdir -p $(PNR_DIR)
	@echo "pnr: synthesis of bqt_$*"
	@$(PNR_FLOW) -f tools/pnr_flow.mk BQT_UNIT=$* \
	    BQT_TOOLS=$(abspath tools) BQT_SYNTH_CORES=$(PNR_SYNTH_CORES) bqt-netlist \
	    || { tail -20 $(PNR_DIR)/netlist/bqt_$*/synth.log; exit 1; }
	@touch $@

# Layout of one unit to GDS, log in build/pnr/bqt_<unit>.log
$(PNR_DIR)/%.done: $(PNR_DIR)/%.synth
	@echo "pnr: layout of bqt_$*, log in $(PNR_DIR)/bqt_$*.log"
	@rm -rf $(PNR_DIR)/logs/asap7/bqt_$* $(PNR_DIR)/reports/asap7/bqt_$* \
	    $(PNR_DIR)/results/asap7/bqt_$* $(PNR_DIR)/objects/asap7/bqt_$*
	@$(PNR_FLOW) BQT_UNIT=$* SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/netlist/bqt_$*/bqt_$*.v) finish \
	    > $(PNR_DIR)/bqt_$*.log 2>&1 || { tail -30 $(PNR_DIR)/bqt_$*.log; exit 1; }
	@$(PNR_FLOW) -f tools/pnr_flow.mk BQT_UNIT=$* BQT_ROOT=$(CURDIR) bqt-signoff \
	    >> $(PNR_DIR)/bqt_$*.log 2>&1 || { tail -30 $(PNR_DIR)/bqt_$*.log; exit 1; }
	@touch $@

# Equivalence of the routed netlist with the RTL, in build/pnr/equiv/bqt_<unit>.
# The exit code is kept for the report reader, which passes only 0.
$(PNR_DIR)/%.equiv: $(PNR_DIR)/%.done $(PNR_DIR)/keys/%.equiv
	@echo "pnr: equivalence of bqt_$*"
	@$(PNR_FLOW) -f tools/pnr_flow.mk BQT_UNIT=$* bqt-equiv > $(PNR_DIR)/bqt_$*.equiv.log 2>&1 \
	    || { cat $(PNR_DIR)/equiv/bqt_$*/verdict.txt; exit 1; }
	@touch $@

include tools/pnr_cls.mk
