# ============================================================================
# pnr_synth_cls_police.tcl
# gatesyn settings for the classifier policer's layout netlist
# ============================================================================

source [file join [file dirname [info script]] pnr_synth.tcl]

# Registers whose power-up value outlasts four clocks of reset stay. With
# the common settings the second equivalence job found no relation within
# 2,615 s and suggested chosen_after_reset (starred).
set_design_rules -keep_power_up 4
