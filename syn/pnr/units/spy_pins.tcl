# ============================================================================
# spy_pins.tcl : register bus and monitor pins of the spy partition
# ============================================================================
# The window decode runs from the bus pins to the monitor strobe flops, so
# all of them are placed together in the middle of the bottom edge.
set spy_bus_pins {}
foreach port [get_ports {spy_req_i spy_write_i spy_addr_i* spy_wdata_i* spy_strb_i* \
                         spy_ready_o spy_err_o mon_snapshot_o mon_clear_o}] {
  lappend spy_bus_pins [get_property $port name]
}
set_io_pin_constraint -region bottom:45-130 -pin_names $spy_bus_pins
