# ============================================================================
# sta.tcl : slow-corner timing of the synthesized epc_top
# ============================================================================

set out_dir   $::env(SYN_DIR)
set period_ps 2500
set io_ps     500

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set libs [lsort [glob -nocomplain $out_dir/lib/*.lib]]
if {[llength $libs] == 0 || ![file readable $out_dir/epc_top.v]} {
    puts "error: no netlist or libraries in $out_dir, run synthesis first"
    exit 1
}
# The macro libraries are in nanoseconds, so the cell libraries are read first
# and the command units are set to theirs.
foreach lib $libs {
    read_liberty $lib
}
set_cmd_units -time ps
read_verilog $out_dir/epc_top.v
link_design epc_top

# ----------------------------------------------------------------------------
# Constraints
# ----------------------------------------------------------------------------
create_clock -name clk -period $period_ps [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  $io_ps -clock clk $data_inputs
set_output_delay $io_ps -clock clk [all_outputs]

# Each reset copy drives a whole unit with no buffer tree until placement,
# so recovery and removal through the copies are left to the layout flow.
set_false_path -from [get_ports rst_n]
set_false_path -through [get_pins u_reset_sync/rst_n_o*]

# ----------------------------------------------------------------------------
# Worst path per unit
# ----------------------------------------------------------------------------
proc unit_of {pin_name} {
    set parts [split $pin_name /]
    if {[llength $parts] < 2} {
        return ports
    }
    set unit [lindex $parts 0]
    regsub {^g_rx\[[0-9]+\]\.} $unit {} unit
    return $unit
}

set ends [find_timing_paths -path_delay max -sort_by_slack \
              -group_path_count 1000000 -endpoint_path_count 1]

set units {}
foreach end $ends {
    set unit [unit_of [get_full_name [get_property $end endpoint]]]
    set slack [get_property $end slack]
    if {[lsearch -exact $units $unit] < 0} {
        lappend units $unit
        set worst($unit) $end
        set failing($unit) 0
        set total($unit) 0.0
    }
    if {$slack < 0} {
        incr failing($unit)
        set total($unit) [expr {$total($unit) + $slack}]
    }
}

puts ""
puts [format "%-16s %12s %10s %14s" unit "worst (ps)" failing "total (ps)"]
foreach unit $units {
    puts [format "%-16s %12.1f %10d %14.1f" $unit \
              [get_property $worst($unit) slack] $failing($unit) $total($unit)]
}

foreach unit $units {
    puts ""
    puts "---- $unit"
    sta::report_path_end $worst($unit)
}

# ----------------------------------------------------------------------------
# Nets between units
# ----------------------------------------------------------------------------
# Every net read by three or more unit instances is listed with the worst
# slack through it, so a wide net left to the layout flow's buffering shows.
proc instance_of {pin_name} {
    return [lindex [split $pin_name /] 0]
}

set shared {}
foreach net [get_nets *] {
    set readers {}
    foreach pin [get_pins -quiet -of_objects $net] {
        if {[get_property $pin direction] ne "input"} {
            continue
        }
        set instance [instance_of [get_full_name $pin]]
        if {[lsearch -exact $readers $instance] < 0} {
            lappend readers $instance
        }
    }
    if {[llength $readers] >= 3} {
        set paths [find_timing_paths -through [get_pins -of_objects $net] -path_delay max]
        set slack none
        if {[llength $paths] > 0} {
            set slack [format "%.1f" [get_property [lindex $paths 0] slack]]
        }
        lappend shared [list [get_full_name $net] [llength $readers] $slack]
    }
}

puts ""
puts [format "%-5s %-32s %8s %12s" kind net readers "slack (ps)"]
foreach item [lsort -index 1 -integer -decreasing $shared] {
    puts [format "%-5s %-32s %8d %12s" net {*}$item]
}

# ----------------------------------------------------------------------------
# Nets between units below the margin
# ----------------------------------------------------------------------------
# Every net that leaves a unit is timed here with no wire and no buffer, so a
# net between units must keep this much slack for the layout flow to spend.
# Each one below it is listed with its driver and the slack at each reader.
set net_margin_ps 300.0

proc leaf_pins {net} {
    set pins {}
    set iterator [$net connected_pin_iterator]
    while {[$iterator has_next]} {
        set pin [$iterator next]
        if {![$pin is_hierarchical] && ![$pin is_top_level_port]} {
            lappend pins $pin
        }
    }
    $iterator finish
    return $pins
}

proc unit_name {pin_name} {
    set parts [split $pin_name /]
    if {[llength $parts] < 3} {
        return top
    }
    return [lindex $parts 0]
}

proc slack_of {object} {
    set slack [get_property $object slack_max]
    if {$slack eq "" || $slack eq "INF"} {
        return 1e30
    }
    return $slack
}

# the clock is not timed before placement
set clock_ports {}
foreach source [get_property [get_clocks clk] sources] {
    lappend clock_ports [get_full_name $source]
}

set tight {}
foreach net [get_nets *] {
    set ports  [get_ports -quiet -of_objects $net]
    if {[llength $ports] > 0 && [lsearch -exact $clock_ports [get_full_name [lindex $ports 0]]] >= 0} {
        continue
    }
    set driver {}
    set loads  {}
    foreach pin [leaf_pins $net] {
        switch [get_property $pin direction] {
            output  { set driver [get_full_name $pin] }
            input   { lappend loads $pin }
        }
    }
    set from port
    if {$driver ne ""} {
        set from [unit_name $driver]
    } elseif {[llength $ports] > 0} {
        set driver [get_full_name [lindex $ports 0]]
    }

    # worst slack per reading unit, output pins counted as one reader
    array unset reader_slack
    foreach pin $loads {
        set unit [unit_name [get_full_name $pin]]
        if {$unit eq $from} {
            continue
        }
        set slack [slack_of $pin]
        if {![info exists reader_slack($unit)] || $slack < $reader_slack($unit)} {
            set reader_slack($unit) $slack
        }
    }
    foreach port $ports {
        if {$from ne "port" && [get_property $port direction] eq "output"} {
            set reader_slack(port) [slack_of $port]
        }
    }

    set net_worst 1e30
    set readers {}
    foreach unit [lsort [array names reader_slack]] {
        set net_worst [expr {min($net_worst, $reader_slack($unit))}]
        lappend readers [format "%s:%.1f" $unit $reader_slack($unit)]
    }
    if {$net_worst < $net_margin_ps} {
        lappend tight [list [get_full_name $net] $driver [format "%.1f" $net_worst] [join $readers ,]]
    }
}

puts ""
puts [format "%-5s %-32s %-36s %12s %s" edge net driver "slack (ps)" "readers (ps)"]
foreach item [lsort -index 2 -real $tight] {
    puts [format "%-5s %-32s %-36s %12s %s" edge {*}$item]
}
