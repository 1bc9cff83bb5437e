# ============================================================================
# config.mk
# Layout settings of one unit at the layout configuration
# ============================================================================

# The unit to lay out is picked on the command line, as BQT_UNIT=qm
BQT_UNIT ?= calloc
BQT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = bqt_$(BQT_UNIT)
export DESIGN_NICKNAME = bqt_$(BQT_UNIT)

# ============================================================================
# Sources and configuration
# ============================================================================

export VERILOG_FILES := $(addprefix $(BQT_ROOT)/rtl/,$(shell grep -v '^\s*\(//\|$$\)' $(BQT_ROOT)/rtl/bqt_top.f))
export SDC_FILE      = $(BQT_ROOT)/syn/pnr/constraint.sdc

# Two ports, four sites, eight services and two banks of 64 cells. At this
# size the cell buffer banks, the admission queue tables and the register
# bridge still map to SRAM and register-file macros, as at full size.
BQT_LAYOUT_CFG = '{ports:2,sites:4,services:8,banks:2,bank_cells:64,max_frame_cells:144,express_depth:4,desc_depth:2,wred_profiles:4,lossless_classes:2}
export VERILOG_TOP_PARAMS = CFG $(BQT_LAYOUT_CFG)

# ============================================================================
# Corners and libraries
# ============================================================================

export CORNER  = WC
export CORNERS = WC BC

BQT_MACROS = \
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

export ADDITIONAL_LEFS = $(foreach macro,$(BQT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BQT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export GDS_ALLOW_EMPTY = fake.*

# The fast-corner library lacks the A to Y arcs of three exclusive-or cells,
# so a path through them would go untimed at that corner. They are added to
# the platform's list, which is set after this file and so is overridden.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* \
    XOR2x1_ASAP7_75t_R XOR2x2_ASAP7_75t_R XNOR2x2_ASAP7_75t_R

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# Hold repair keeps 10 ps of room at every corner
export HOLD_SLACK_MARGIN = 10
