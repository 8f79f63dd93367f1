# ============================================================================
# constraint.sdc : 400 MHz clock and unit-boundary budget
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 20 [get_clocks clk]

# ----------------------------------------------------------------------------
# Registered boundary budget
# ----------------------------------------------------------------------------
# A registered output is launched by a flop and spends the clock insertion,
# clock-to-Q and its drive of the top-level route, 500 ps in all. The
# consumer therefore sees its inputs 500 ps after the edge, and an output
# must be valid 2000 ps before the next edge.
set reg_launch_max 500
set reg_launch_min 40
set reg_capture    [expr {$clk_period - $reg_launch_max}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max $reg_launch_max -clock clk $data_inputs
set_input_delay  -min $reg_launch_min -clock clk $data_inputs
set_output_delay -max $reg_capture    -clock clk [all_outputs]
set_output_delay -min 0               -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Unregistered boundaries
# ----------------------------------------------------------------------------
# Each entry of the partition's lists is a port pattern and the time in ps
# that the far side of the boundary spends on it.
if {[info exists ::env(PNR_UNREGISTERED_IN)]} {
    foreach {pattern far_ps} $::env(PNR_UNREGISTERED_IN) {
        set_input_delay -max $far_ps -clock clk [get_ports $pattern]
    }
}
if {[info exists ::env(PNR_UNREGISTERED_OUT)]} {
    foreach {pattern far_ps} $::env(PNR_UNREGISTERED_OUT) {
        set_output_delay -max $far_ps -clock clk [get_ports $pattern]
    }
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n comes from the unit's copy flop in epc_reset_sync, and recovery and
# removal against it are not timed inside a partition.
if {[llength [get_ports -quiet rst_n]] > 0} {
    set_false_path -from [get_ports rst_n]
}
