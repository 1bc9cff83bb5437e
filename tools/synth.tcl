# ============================================================================
# synth.tcl
# gatesyn script for full-size synthesis of either top
# ============================================================================

# Arguments, as -name value pairs
set options [dict create \
    -top     bqt_top \
    -list    {} \
    -sdc     {} \
    -libs    {} \
    -dont    {} \
    -out     build/synth \
    -threads 1 \
    -paths   10]
foreach {name value} $argv {
  if {![dict exists $options $name]} {
    error "unknown argument $name"
  }
  dict set options $name $value
}
set top     [dict get $options -top]
set out_dir [dict get $options -out]

# Instance and module of every unit kept apart, by top
set units_by_top {
  bqt_top {
    u_adm     bqt_adm
    u_calloc  bqt_calloc
    u_cbuf    bqt_cbuf
    u_qm      bqt_qm
    u_sched   bqt_sched
    u_shp     bqt_shp
    u_deq     bqt_deq
    u_regs    bqt_regs
  }
  bqt_cls_top {
    u_buf     bqt_cls_buf
    u_parse   bqt_cls_parse
    u_lookup  bqt_cls_lookup
    u_police  bqt_cls_police
    u_egress  bqt_cls_egress
    u_regs    bqt_cls_regs
  }
}

# ============================================================================
# File list
# ============================================================================

# Reads a .f list: files, -f and -F lists, +incdir+, +define+, -I and -D.
# Paths count from the folder of their list, as under -F.
proc read_list {path files_var includes_var defines_var} {
  upvar $files_var files $includes_var includes $defines_var defines
  set channel [open $path]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  regsub -all {(^|\n)\s*#[^\n]*} $text "\n" text
  set words [regexp -all -inline {\S+} $text]

  while {[llength $words]} {
    set words [lassign $words word]
    switch -glob -- $word {
      -f -
      -F {
        set words [lassign $words nested]
        if {$word eq "-F" && [file pathtype $nested] eq "relative"} {
          set nested [file join [file dirname $path] $nested]
        }
        read_list $nested files includes defines
      }
      +incdir+* {
        foreach dir [lrange [split [string trimright $word +] +] 2 end] {
          lappend includes [file join [file dirname $path] $dir]
        }
      }
      +define+* {
        lappend defines {*}[lrange [split [string trimright $word +] +] 2 end]
      }
      -I* -
      -D* {
        set value [string range $word 2 end]
        if {$value eq ""} {
          set words [lassign $words value]
        }
        if {[string match -I* $word]} {
          lappend includes [file join [file dirname $path] $value]
        } else {
          lappend defines $value
        }
      }
      -* -
      +* {
        puts "synth: passing over $word in $path"
      }
      default {
        if {[file pathtype $word] eq "relative"} {
          set word [file join [file dirname $path] $word]
        }
        lappend files $word
      }
    }
  }
}

set files    {}
set includes {}
set defines  {}
read_list [dict get $options -list] files includes defines

# ============================================================================
# Libraries and settings
# ============================================================================

set_thread_count [dict get $options -threads]

# Standard cells come first because the first library sets the time unit
read_liberty -dont_use [dict get $options -dont] {*}[dict get $options -libs]

set read_options [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
read_rtl {*}$read_options $files

# A unit synthesized alone keeps no hierarchy and reports under "top"
set units {}
if {[dict exists $units_by_top $top]} {
  set units [dict get $units_by_top $top]
}
if {[dict size $units]} {
  set_keep_hierarchy {*}[dict values $units]
}

# Signals that reach many register and macro data pins get their buffer trees
# here. Left to layout, the write data and address nets of the macro arrays
# time as single gates driving hundreds of femtofarads.
set_layout_estimate -figures {pin_trees 4}

set_design_rules -same_polarity
set_reset_inputs {rst_n presetn}

read_sdc [dict get $options -sdc]

# ============================================================================
# Synthesis
# ============================================================================

synthesize

file delete -force $out_dir/reports
file mkdir $out_dir/reports
write_netlist $out_dir/$top.v

report_results                              > $out_dir/reports/results.txt
report_estimate -path_count 4               > $out_dir/reports/estimate.txt
report_cell_usage                           > $out_dir/reports/cells.txt
report_memories                             > $out_dir/reports/memories.txt
report_check_types -violators               > $out_dir/reports/design_rules.txt
report_checks -path_count 50                > $out_dir/reports/paths.txt
report_checks -path_count 1000 -format end  > $out_dir/reports/endpoints.txt

# ============================================================================
# Clock crossings
# ============================================================================

# The constraints bound every path between the two clocks by a maximum
# delay. A direction with no timed path means that the bound is gone, which
# fails the run rather than leaving the crossing unchecked. Only the two tops
# and their register units have both clocks.
set crossings {}
if {$top in {bqt_top bqt_regs bqt_cls_top bqt_cls_regs}} {
  set crossings {
    pclk clk
    clk  pclk
  }
}

set crossing_worst [dict create]
foreach {from to} $crossings {
  set crossing_file $out_dir/reports/crossing_${from}_${to}.txt
  report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 4 > $crossing_file
  set channel [open $crossing_file]
  set text [read $channel]
  close $channel
  if {![regexp -line {^Endpoint (\S+), slack (-?[0-9.]+)} $text -> pin slack]} {
    error "synth: no timed path from $from to $to in $crossing_file"
  }
  dict set crossing_worst "$from $to" [list $slack $pin]
}

# ============================================================================
# Per-unit figures
# ============================================================================

# Cells and pins by the unit that holds them, the top's own under "top"
proc unit_of {name} {
  set prefix [lindex [split $name /] 0]
  if {[dict exists $::units $prefix]} {
    return $prefix
  }
  return top
}

set unit_names [concat [dict keys $units] top]
foreach unit $unit_names {
  dict set cell_count $unit 0
  dict set macro_count $unit 0
  dict set logic_area $unit 0.0
  dict set macro_area $unit 0.0
  dict set worst $unit 1e30
  dict set failing $unit 0
}

foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  set area [get_property $cell area]
  dict incr cell_count $unit
  if {[get_property $cell is_macro]} {
    dict incr macro_count $unit
    dict set macro_area $unit [expr {[dict get $macro_area $unit] + $area}]
  } else {
    dict set logic_area $unit [expr {[dict get $logic_area $unit] + $area}]
  }
}

# Setup endpoints are register and macro data pins, and the outputs. Bits
# of one bus are one group, so the worst paths of a unit are distinct ones
# rather than one bus bit by bit.
proc bus_name {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

foreach unit $unit_names {
  dict set groups $unit [dict create]
}

foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set unit [unit_of $name]
  set bus [bus_name $name]
  set failed [expr {$slack < 0}]
  dict incr failing $unit $failed

  set unit_groups [dict get $groups $unit]
  if {![dict exists $unit_groups $bus]} {
    dict set unit_groups $bus [list $slack $name $failed]
  } else {
    lassign [dict get $unit_groups $bus] group_slack group_pin group_failed
    if {$slack < $group_slack} {
      set group_slack $slack
      set group_pin $name
    }
    dict set unit_groups $bus [list $group_slack $group_pin [expr {$group_failed + $failed}]]
  }
  dict set groups $unit $unit_groups
}

# ============================================================================
# Per-unit reports
# ============================================================================

set path_count [dict get $options -paths]

foreach unit $unit_names {
  set ranked {}
  dict for {bus group} [dict get $groups $unit] {
    lappend ranked [list {*}$group $bus]
  }
  set ranked [lrange [lsort -real -index 0 $ranked] 0 [expr {$path_count - 1}]]
  if {[llength $ranked]} {
    dict set worst $unit [lindex $ranked 0 0]
  }

  set pins [lmap group $ranked {lindex $group 1}]
  set paths_file $out_dir/reports/$unit.paths.txt
  file delete $paths_file
  if {[llength $pins]} {
    report_checks -to $pins -path_count $path_count > $paths_file
  }

  # Start of each path, read back from its full report
  set starts [dict create]
  if {[file exists $paths_file]} {
    set channel [open $paths_file]
    set end {}
    foreach line [split [read $channel] \n] {
      if {[regexp {^Endpoint (\S+),} $line -> end]} {
        continue
      }
      if {[regexp {^Startpoint (\S+),} $line -> start]} {
        dict set starts $end $start
      }
    }
    close $channel
  }

  set worst_file [open $out_dir/reports/$unit.worst.txt w]
  puts $worst_file [format "%10s %7s  %s" slack_ps failing "start -> end"]
  foreach group $ranked {
    lassign $group slack pin failed bus
    set start -
    if {[dict exists $starts $pin]} {
      set start [bus_name [dict get $starts $pin]]
    }
    puts $worst_file [format "%10.1f %7d  %s -> %s" $slack $failed $start $bus]
  }
  close $worst_file
}

# ============================================================================
# Summary
# ============================================================================

set summary [open $out_dir/summary.txt w]
puts $summary [format "%-9s %9s %7s %12s %12s %12s %11s %9s" \
    unit cells macros logic_um2 macro_um2 total_um2 worst_ps failing]
foreach unit $unit_names {
  set slack [dict get $worst $unit]
  if {$slack >= 1e29} {
    set slack_text none
  } else {
    set slack_text [format %.0f $slack]
  }
  set logic [dict get $logic_area $unit]
  set macro [dict get $macro_area $unit]
  puts $summary [format "%-9s %9d %7d %12.1f %12.1f %12.1f %11s %9d" \
      $unit [dict get $cell_count $unit] [dict get $macro_count $unit] \
      $logic $macro [expr {$logic + $macro}] $slack_text [dict get $failing $unit]]
}
puts $summary ""
foreach {from to} $crossings {
  lassign [dict get $crossing_worst "$from $to"] slack pin
  puts $summary [format "crossing %-4s to %-4s worst_ps %.0f at %s" $from $to $slack $pin]
}
if {![llength $crossings]} {
  puts $summary "No clock crossing in $top."
}
puts $summary ""
puts $summary "Slack is setup at the slow corner with ideal clocks and wires by fan-out."
puts $summary "A unit owns the paths that end in it, and failing counts endpoint bits."
puts $summary "The estimate of the layout (FLOW-040 in synth.log) counts the clock tree."
close $summary
