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
# Clock leaf of the boundary
# ----------------------------------------------------------------------------
# Every boundary delay is taken against the clock arrival at one flop of the
# partition, which stands for the neighbour's flop on its own tree of the same
# depth. The first flop by name is used, so that every stage picks the same one.
proc epc_boundary_leaf {} {
    set leaves {}
    foreach pin [all_registers -edge_triggered -clock_pins] {
        set cell [get_cells -of_objects $pin]
        if {[string match "DFF*" [get_property $cell ref_name]]} {
            lappend leaves [get_full_name $pin]
        }
    }
    if {[llength $leaves] == 0} {
        error "no flop to take the boundary delays against"
    }
    return [get_pins [lindex [lsort $leaves] 0]]
}
set leaf [epc_boundary_leaf]

# ----------------------------------------------------------------------------
# Registered boundary budget
# ----------------------------------------------------------------------------
# A registered output is launched by a flop and spends clock-to-Q and its
# drive of the top-level route, 500 ps in all after its clock leaf, so an
# output must be valid 2000 ps before the next edge at that leaf. The early
# arrival of 40 ps is the fastest clock-to-Q and route of the launching flop,
# and it is counted from the leaf because that flop's tree delays it by the
# same insertion as the capturing flop's.
#
# OpenSTA keeps one reference pin per port for both the minimum and the
# maximum delay, so the late arrival moves out by the insertion delay as well.
# An input loses that time, and an output's required time moves out by the
# same amount, so a path across a boundary keeps its 2500 ps.
set reg_launch_max 500
set reg_launch_min 40
set reg_capture    [expr {$clk_period - $reg_launch_max}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max $reg_launch_max -clock clk -reference_pin $leaf $data_inputs
set_input_delay  -min $reg_launch_min -clock clk -reference_pin $leaf $data_inputs
set_output_delay -max $reg_capture    -clock clk -reference_pin $leaf [all_outputs]
set_output_delay -min 0               -clock clk -reference_pin $leaf [all_outputs]

# ----------------------------------------------------------------------------
# Unregistered boundaries
# ----------------------------------------------------------------------------
# Each entry of the partition's lists is a port pattern and the time in ps
# that the far side of the boundary spends on it.
if {[info exists ::env(PNR_UNREGISTERED_IN)]} {
    foreach {pattern far_ps} $::env(PNR_UNREGISTERED_IN) {
        set_input_delay -max $far_ps -clock clk -reference_pin $leaf [get_ports $pattern]
    }
}
if {[info exists ::env(PNR_UNREGISTERED_OUT)]} {
    foreach {pattern far_ps} $::env(PNR_UNREGISTERED_OUT) {
        set_output_delay -max $far_ps -clock clk -reference_pin $leaf [get_ports $pattern]
    }
}

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# rst_n comes from the unit's own copy flop in epc_reset_sync, so it is timed
# as a registered input and recovery and removal are checked against it. The
# synchronizer's own rst_n_i is timed with the other inputs.
if {[llength [get_ports -quiet rst_n]] > 0} {
    set_input_delay -max $reg_launch_max -clock clk -reference_pin $leaf [get_ports rst_n]
    set_input_delay -min $reg_launch_min -clock clk -reference_pin $leaf [get_ports rst_n]
}
