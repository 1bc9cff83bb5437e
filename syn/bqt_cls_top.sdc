# ============================================================================
# bqt_cls_top.sdc
# Timing constraints for the classifier top
# ============================================================================

# The ASAP7 libraries count time in picoseconds
set core_period      2777
set apb_period       10000

set core_in_max      [expr {0.20 * $core_period}]
set core_in_min      [expr {0.02 * $core_period}]
set core_out_max     [expr {0.20 * $core_period}]
set core_out_min     [expr {0.02 * $core_period}]
set apb_in_max       [expr {0.30 * $apb_period}]
set apb_in_min       [expr {0.01 * $apb_period}]
set apb_out_max      [expr {0.30 * $apb_period}]
set apb_out_min      [expr {0.01 * $apb_period}]

# ============================================================================
# Clocks
# ============================================================================

create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period  [get_ports pclk]

# The clocks are unrelated. Every crossing goes through the synchronizers or
# the register crossing, whose request and response data are held stable
# while the control bit passes a two-flop synchronizer. The groups keep their
# paths so that each crossing can be bounded below.
set_clock_groups -asynchronous -allow_paths \
    -group [get_clocks clk] -group [get_clocks pclk]

# The held data must settle before the synchronized control lets the far side
# sample it, which takes at least two cycles of the far clock. One core period
# bounds every crossing path, data and synchronizer inputs alike, in both
# directions, without the clock latencies. Hold has no meaning between the
# clocks.
set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks pclk] -to [get_clocks clk]
set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk] -to [get_clocks pclk]
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

# ============================================================================
# Core clock ports
# ============================================================================

set core_inputs [get_ports {
    s_axis_tvalid
    s_axis_tdata[*]
    s_axis_tkeep[*]
    s_axis_tlast
    s_axis_tuser[*]
    m_axis_tready
}]

set core_outputs [get_ports {
    s_axis_tready
    m_axis_tvalid
    m_axis_tdata[*]
    m_axis_tkeep[*]
    m_axis_tlast
    m_axis_tuser[*]
}]

set_input_delay  -clock clk -max $core_in_max  $core_inputs
set_input_delay  -clock clk -min $core_in_min  $core_inputs
set_input_delay  -clock clk -max $core_in_max  [get_ports rst_n]
set_input_delay  -clock clk -min $core_in_min  [get_ports rst_n]
set_output_delay -clock clk -max $core_out_max $core_outputs
set_output_delay -clock clk -min $core_out_min $core_outputs

# ============================================================================
# APB clock ports
# ============================================================================

set apb_inputs [get_ports {
    psel
    penable
    pwrite
    paddr[*]
    pwdata[*]
    pstrb[*]
    pprot[*]
}]

set apb_outputs [get_ports {
    pready
    prdata[*]
    pslverr
}]

set_input_delay  -clock pclk -max $apb_in_max  $apb_inputs
set_input_delay  -clock pclk -min $apb_in_min  $apb_inputs
set_input_delay  -clock pclk -max $apb_in_max  [get_ports presetn]
set_input_delay  -clock pclk -min $apb_in_min  [get_ports presetn]
set_output_delay -clock pclk -max $apb_out_max $apb_outputs
set_output_delay -clock pclk -min $apb_out_min $apb_outputs

# ============================================================================
# Resets
# ============================================================================

# Recovery at the asynchronous reset pins is not checked here. The reset
# nets are not buffered before placement, so a time on them would mean
# nothing. The layout constraints time them behind the reset trees.
set_false_path -to [all_registers -async_pins]

# ============================================================================
# Port environment
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# ============================================================================
# Design rules
# ============================================================================

# Same transition limit as the slow-corner libraries give
set_max_transition 320 [current_design]
