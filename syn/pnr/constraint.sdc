# ============================================================================
# constraint.sdc
# Timing constraints of one unit in layout
# ============================================================================

# The ASAP7 libraries count time in picoseconds
set core_period      2777
set apb_period       10000

# Device ports keep the budgets of the top-level constraints
set core_in_max      [expr {0.20 * $core_period}]
set core_in_min      [expr {0.02 * $core_period}]
set core_out_max     [expr {0.20 * $core_period}]
set core_out_min     [expr {0.02 * $core_period}]
set apb_in_max       [expr {0.30 * $apb_period}]
set apb_in_min       [expr {0.01 * $apb_period}]
set apb_out_max      [expr {0.30 * $apb_period}]
set apb_out_min      [expr {0.01 * $apb_period}]

# A port between two units gets 30% of the period outside the unit, which
# leaves 40% to a path that passes straight through one. Units laid out
# alone at these budgets are not proven to meet the clock once joined.
set unit_in_max      [expr {0.30 * $core_period}]
set unit_in_min      [expr {0.02 * $core_period}]
set unit_out_max     [expr {0.30 * $core_period}]
set unit_out_min     [expr {0.02 * $core_period}]

# ============================================================================
# Clocks
# ============================================================================

set clock_ports {}

if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $core_period [get_ports clk]
  lappend clock_ports clk
}

if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  lappend clock_ports pclk
}

# ============================================================================
# Clock crossing
# ============================================================================

# The clocks are unrelated, and their paths are kept so that the crossing
# can be bounded. The register bridge holds its request and response data
# stable while the control bit passes a two-flop synchronizer, and the far
# side samples the data at least two of its cycles later. One core period
# from launch to capture, without the clock latencies, lets the data settle
# first whatever the clock trees add. Hold has no meaning between them.
if {[llength [get_clocks -quiet clk]] && [llength [get_clocks -quiet pclk]]} {
  set_clock_groups -asynchronous -allow_paths \
      -group [get_clocks clk] -group [get_clocks pclk]
  set_max_delay $core_period -ignore_clock_latency \
      -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay $core_period -ignore_clock_latency \
      -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}

# ============================================================================
# Port groups
# ============================================================================

set device_core_ports {
  s_axis_* m_axis_* credit_return* pfc_xoff*
}
set device_apb_ports {
  psel penable pwrite paddr* pwdata* pstrb* pprot* pready prdata* pslverr presetn
}

proc port_names {ports} {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  return $names
}

proc port_group {names patterns} {
  set group {}
  foreach name $names {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend group $name
        break
      }
    }
  }
  return $group
}

proc port_rest {names groups} {
  set rest {}
  foreach name $names {
    set found 0
    foreach group $groups {
      if {[lsearch -exact $group $name] >= 0} {
        set found 1
        break
      }
    }
    if {!$found} {
      lappend rest $name
    }
  }
  return $rest
}

set input_names  [port_rest [port_names [all_inputs]] [list $clock_ports]]
set output_names [port_names [all_outputs]]

set core_inputs  [port_group $input_names $device_core_ports]
set apb_inputs   [port_group $input_names $device_apb_ports]
set unit_inputs  [port_rest $input_names [list $core_inputs $apb_inputs]]
set core_outputs [port_group $output_names $device_core_ports]
set apb_outputs  [port_group $output_names $device_apb_ports]
set unit_outputs [port_rest $output_names [list $core_outputs $apb_outputs]]

# ============================================================================
# Port delays
# ============================================================================

# Every port but the clocks gets a minimum and a maximum delay. The resets
# are among them, so that recovery and removal at the reset pins are timed
# behind the reset trees that layout builds.
if {[llength $core_inputs]} {
  set_input_delay  -clock clk  -max $core_in_max  [get_ports $core_inputs]
  set_input_delay  -clock clk  -min $core_in_min  [get_ports $core_inputs]
}
if {[llength $core_outputs]} {
  set_output_delay -clock clk  -max $core_out_max [get_ports $core_outputs]
  set_output_delay -clock clk  -min $core_out_min [get_ports $core_outputs]
}
if {[llength $apb_inputs]} {
  set_input_delay  -clock pclk -max $apb_in_max   [get_ports $apb_inputs]
  set_input_delay  -clock pclk -min $apb_in_min   [get_ports $apb_inputs]
}
if {[llength $apb_outputs]} {
  set_output_delay -clock pclk -max $apb_out_max  [get_ports $apb_outputs]
  set_output_delay -clock pclk -min $apb_out_min  [get_ports $apb_outputs]
}
if {[llength $unit_inputs]} {
  set_input_delay  -clock clk  -max $unit_in_max  [get_ports $unit_inputs]
  set_input_delay  -clock clk  -min $unit_in_min  [get_ports $unit_inputs]
}
if {[llength $unit_outputs]} {
  set_output_delay -clock clk  -max $unit_out_max [get_ports $unit_outputs]
  set_output_delay -clock clk  -min $unit_out_min [get_ports $unit_outputs]
}

# ============================================================================
# Port environment
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Same transition limit as the slow-corner libraries give
set_max_transition 320 [current_design]
