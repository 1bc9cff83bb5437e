# ============================================================================
# pnr_synth_cls_lookup.tcl
# gatesyn settings for the classifier lookup's layout netlist
# ============================================================================

source [file join [file dirname [info script]] pnr_synth.tcl]

# Registers whose power-up value outlasts four clocks of reset stay. With
# the common settings 709 registers of the reference had no partner, and
# eqcheck refuted the netlist at the express bit of classified, from a
# power-up in which such registers differed. With them kept and their
# power-up coupled, the netlist is proven equal to the RTL.
set_design_rules -keep_power_up 4
