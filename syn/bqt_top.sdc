# ============================================================================
# bqt_top.sdc
# Timing constraints for the traffic manager top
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

# Every crossing goes through the synchronizers or a request and acknowledge
# handshake whose data is held stable, so no path between the clocks is timed.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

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
    credit_return[*]
    pfc_pause[*]
}]

set core_outputs [get_ports {
    s_axis_tready
    m_axis_tvalid
    m_axis_tdata[*]
    m_axis_tkeep[*]
    m_axis_tlast
    m_axis_tdest[*]
    m_axis_tuser[*]
    pfc_xoff[*]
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
