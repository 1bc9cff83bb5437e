# ============================================================================
# pnr_synth.tcl
# gatesyn settings for the layout netlist of a unit
# ============================================================================

# Registers store their own value, so that eqcheck can pair them
set_design_rules -same_polarity

# The register unit keeps every register of the source under its own name.
# eqcheck's crossing rule then finds a partner for each register beside the
# clock crossing, which it needs to look for pulses there.
if {$::env(DESIGN_NAME) eq "bqt_regs"} {
  set_register_policy keep
}
