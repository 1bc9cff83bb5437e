# ============================================================================
# pnr_synth_sched.tcl
# gatesyn settings for the scheduler's layout netlist
# ============================================================================

source [file join [file dirname [info script]] pnr_synth.tcl]

# Registers whose power-up value outlasts four clocks of reset stay, also
# constant and equal ones. eqcheck then finds a partner for every register
# without a reset and can prove the start from power-up.
set_design_rules -keep_power_up 4
