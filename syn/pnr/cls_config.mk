# ============================================================================
# cls_config.mk
# Layout settings of one classifier unit
# ============================================================================

# The unit to lay out is picked on the command line, as BQT_UNIT=cls_lookup.
# Platform, corners, macros, cell list and placement are the traffic
# manager's, read from its settings.
BQT_UNIT ?= cls_buf

include $(dir $(DESIGN_CONFIG))config.mk

# ============================================================================
# Sources and configuration
# ============================================================================

export VERILOG_FILES := $(addprefix $(BQT_ROOT)/rtl/,$(shell grep -v '^\s*\(//\|$$\)' $(BQT_ROOT)/rtl/bqt_cls_top.f))

# Every unit stays under 40,000 cells at full size, so none is reduced
export VERILOG_TOP_PARAMS = CFG bqt_cls_pkg::BQT_CLS_CFG_FULL

# ============================================================================
# Macro placement
# ============================================================================

# The macros' pin columns are kept off the vertical tracks, without which
# the router left hundreds of violations at the pins of some macros
export POST_MACRO_PLACE_TCL = $(BQT_ROOT)/syn/pnr/macro_snap.tcl

# The frame buffer and the policer get a wider halo beside the macros' pin
# columns and a larger core to hold it. With the common 2 um halo the router
# left a few hundred violations at pin columns that faced another macro's
# pins or the ports at the die's edge. The lookup and the register unit were
# tried the same way and left more violations than with the common halo, so
# they keep it.
BQT_CLS_WIDE_HALO_UNITS = cls_buf cls_police

ifneq ($(filter $(BQT_UNIT),$(BQT_CLS_WIDE_HALO_UNITS)),)
export MACRO_PLACE_HALO = 5 2
export CORE_UTILIZATION = 30
endif
