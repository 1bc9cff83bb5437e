# ============================================================================
# signoff.tcl
# Timing at each corner and wiring of a finished layout
# ============================================================================

# Reads the flow's final database, constraints and parasitics, and writes
# the report that check_reports.py reads, to the file named by BQT_SIGNOFF.

set results $::env(RESULTS_DIR)
set report  $::env(BQT_SIGNOFF)
set corners $::env(CORNERS)

# ============================================================================
# Design
# ============================================================================

define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

read_db  $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# ============================================================================
# Timing
# ============================================================================

# Time once ahead of the report, so that library warnings go to the log
worst_slack -max

file delete -force $report
set channel [open $report w]
puts $channel "design [[ord::get_db_block] getName]"
close $channel

# Worst slack of every path group, setup at max and hold at min delay
foreach corner $corners {
  foreach delay {max min} {
    set channel [open $report a]
    puts $channel "section $delay $corner"
    close $channel
    report_checks -path_delay $delay -scenes $corner -format slack_only >> $report
  }
}

# ============================================================================
# Wiring
# ============================================================================

# A signal net with two or more pins and no wire is unrouted
set block     [ord::get_db_block]
set nets      0
set unrouted  0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}

set channel [open $report a]
puts $channel "section wiring"
puts $channel "nets $nets"
puts $channel "unrouted $unrouted"
puts $channel "end"
close $channel
