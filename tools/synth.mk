# ============================================================================
# synth.mk
# Full-size synthesis target for the Makefile
# ============================================================================

SYNTH_TOOL     ?= gatesyn
SYNTH_TOP      ?= bqt_top
SYNTH_DIR      ?= build/synth
SYNTH_SDC      ?= syn/bqt_top.sdc
SYNTH_LIST     ?= rtl/bqt_top.f
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_PATHS    ?= 10
SYNTH_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner RVT cells, as the platform's WC corner lists them
SYNTH_CELL_LIBS = \
    $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Every macro that the RAM wrappers can pick
SYNTH_MACROS = \
    fakeram7_2048x39 \
    fakeram7_256x256 \
    fakeram7_256x32 \
    fakeram7_256x34 \
    fakeram7_128x64 \
    fakeram7_64x28 \
    fakeram7_64x25 \
    fakeram7_64x21 \
    fakeregfile_128x64 \
    fakeregfile_64x64 \
    fakeregfile_32x46

SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)

# Same list as the platform's DONT_USE_CELLS
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Classifier top
SYNTH_CLS_DIR  ?= build/synth_cls
SYNTH_CLS_SDC  ?= syn/bqt_cls_top.sdc
SYNTH_CLS_LIST ?= rtl/bqt_cls_top.f

# ============================================================================
# Synthesis
# ============================================================================

# Command for $(1) top, $(2) file list, $(3) constraints, $(4) output folder
synth_run = $(SYNTH_TOOL) tools/synth.tcl \
    -top $(1) \
    -list $(2) \
    -sdc $(3) \
    -libs "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
    -dont "$(SYNTH_DONT_USE)" \
    -out $(4) \
    -threads $(SYNTH_THREADS) \
    -paths $(SYNTH_PATHS)

# Recipe for $(1) top, $(2) file list, $(3) constraints, $(4) output folder
define synth_recipe
	@test -d $(SYNTH_LIB_DIR) || { echo "$@: no libraries in '$(SYNTH_LIB_DIR)', set FLOW_HOME"; exit 1; }
	@mkdir -p $(4)
	@echo "$@: $(2) into $(4), log in $(4)/synth.log"
	@$(call synth_run,$(1),$(2),$(3),$(4)) > $(4)/synth.log 2>&1 || { tail -20 $(4)/synth.log; exit 1; }
	@grep -e FLOW-040 -e FLOW-042 $(4)/synth.log || true
	@cat $(4)/summary.txt
endef

.PHONY: synth synth-cls

synth: $(SYNTH_LIST)
	$(call synth_recipe,$(SYNTH_TOP),$(SYNTH_LIST),$(SYNTH_SDC),$(SYNTH_DIR))

synth-cls: $(SYNTH_CLS_LIST)
	$(call synth_recipe,bqt_cls_top,$(SYNTH_CLS_LIST),$(SYNTH_CLS_SDC),$(SYNTH_CLS_DIR))
