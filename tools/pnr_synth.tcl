# ============================================================================
# pnr_synth.tcl
# gatesyn settings for the layout netlist of a unit
# ============================================================================

# Registers store their own value, so that eqcheck can pair them
set_design_rules -same_polarity
