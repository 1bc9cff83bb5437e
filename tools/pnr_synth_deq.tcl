# ============================================================================
# pnr_synth_deq.tcl
# gatesyn settings for the dequeue unit's layout netlist
# ============================================================================

source [file join [file dirname [info script]] pnr_synth.tcl]

# Registers whose power-up value outlasts four clocks of reset stay, also
# those that load only a constant (the unused bits of the egress FIFO's
# destination). eqcheck then finds a partner for every register without a
# reset and can prove the start from power-up.
set_design_rules -keep_power_up 4
