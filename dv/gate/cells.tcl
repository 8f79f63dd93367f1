# ============================================================================
# cells.tcl : ASAP7 cell models and netlist clock checks
# ============================================================================

yosys -import

set syn_dir  $::env(SYN_DIR)
set gate_dir $::env(GATE_DIR)
set lib_dir  $syn_dir/lib
set netlist  $syn_dir/epc_top.v

# ----------------------------------------------------------------------------
# Libraries of the synthesis run
# ----------------------------------------------------------------------------
set cell_libs  [lsort [glob -nocomplain $lib_dir/asap7sc7p5t_*.lib]]
set macro_libs [lsort [glob -nocomplain $lib_dir/fake*.lib]]
if {[llength $cell_libs] == 0} {
    error "no cell libraries in $lib_dir"
}
foreach path [list $netlist {*}$cell_libs {*}$macro_libs] {
    if {[file mtime $path] > [file mtime $netlist]} {
        error "$path is newer than the netlist"
    }
}

# ----------------------------------------------------------------------------
# Cell models
# ----------------------------------------------------------------------------
# Cells without a function (clock gates, fillers, taps) are left out, so a
# netlist that uses one fails to elaborate instead of simulating an empty cell.
foreach lib $cell_libs {
    read_liberty -ignore_miss_func $lib
}

# Every flop model carries a second state for an inverted output that no pin
# uses. It is removed, which halves the flop processes in simulation.
opt_clean
write_verilog -noattr $gate_dir/cells.v
design -reset

# No initial blocks
foreach path [list $gate_dir/cells.v $netlist {*}[glob dv/gate/macros/*.v]] {
    set handle [open $path r]
    set text [read $handle]
    close $handle
    if {[regexp {\minitial\M} $text]} {
        error "$path holds an initial block, so the simulation would not start from X"
    }
}

# ----------------------------------------------------------------------------
# Netlist clocks
# ----------------------------------------------------------------------------
foreach lib [concat $cell_libs $macro_libs] {
    read_liberty -lib $lib
}
read_verilog -noblackbox $netlist
hierarchy -check -top epc_top
flatten
opt_clean

# Zero-delay simulation is free of races only while every flop and macro is
# clocked by the clk port itself, with no latch and no gate. The aligner's
# falling-edge flops sample and change half a cycle from every rising edge,
# so they cannot race a rising-edge flop.
select -assert-none t:DHL* t:DLL* t:ICG* t:SDF*
select -set sequential t:DFF* t:ASYNC_DFF* t:fake*
select -assert-min 1 @sequential
select -assert-none @sequential {%x:+[CLK,clk,rclk,wclk]} @sequential %d w:clk %d

tee -q -o $gate_dir/netlist.json stat -json
