# ============================================================================
# synth.tcl : ASAP7 synthesis of epc_top at the slow corner
# ============================================================================

yosys -import

# ----------------------------------------------------------------------------
# Platform files
# ----------------------------------------------------------------------------
if {![info exists ::env(FLOW_HOME)]} {
    error "FLOW_HOME is not set"
}
set out_dir   $::env(SYN_DIR)
set top       epc_top
if {[info exists ::env(SYN_TOP)] && $::env(SYN_TOP) ne ""} {
    set top $::env(SYN_TOP)
}
set nldm_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set lib_dir   $out_dir/lib
set period_ps 2500

set cell_libs {
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
}
set macro_libs {
    fakeregfile_128x64.lib
    fakeregfile_32x46.lib
    fakeram7_256x34.lib
    fakeram7_256x256.lib
    fakeram_256x128.lib
}
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# abc and dfflibmap want plain Liberty text, so the libraries are unpacked
file mkdir $lib_dir
set libs {}
foreach name [concat $cell_libs $macro_libs] {
    set source $nldm_dir/$name
    if {![file readable $source]} {
        error "missing platform file $source"
    }
    if {[file extension $name] eq ".gz"} {
        set target $lib_dir/[file rootname $name]
        exec gzip -dc $source > $target
    } else {
        set target $lib_dir/$name
        file copy -force $source $target
    }
    lappend libs $target
}
set seq_lib [lsearch -inline $libs *SEQ*]

set lib_args {}
set dont_use_args {}
foreach lib [lrange $libs 0 [expr {[llength $cell_libs] - 1}]] {
    lappend lib_args -liberty $lib
}
foreach pattern $dont_use {
    lappend dont_use_args -dont_use $pattern
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
foreach lib [lrange $libs [llength $cell_libs] end] {
    read_liberty -lib $lib
}
read_slang -DEPC_ASAP7 --keep-hierarchy -f rtl/epc_top.f --top $top
hierarchy -check -top $top

# slang puts a keep attribute on the register's wire only, so it is copied to
# the flop that drives the wire. Copied registers would otherwise be merged.
setattr -set keep 1 a:keep {%ci1:+[Q]} c:* %i

# Units below epc_top keep their own module, so area and paths can be
# reported per unit. Everything inside a unit is flattened into it.
setattr -mod -set keep_hierarchy 1 $top/t:* %M

# ----------------------------------------------------------------------------
# Generic synthesis and mapping
# ----------------------------------------------------------------------------
synth -top $top -flatten
opt_clean -purge

# abc buffers and sizes the mapped logic only when it is given a driver and
# a load, so high-fanout enables are not left on a single x1 gate.
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.0"
close $constr

dfflibmap -liberty $seq_lib {*}$dont_use_args
abc -D $period_ps -constr $out_dir/abc.constr {*}$lib_args {*}$dont_use_args
opt_clean -purge

hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets
opt_clean -purge

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
tee -q -o $out_dir/stat.json stat -json {*}$lib_args
tee -o $out_dir/stat.rpt stat {*}$lib_args
write_verilog -noexpr -noattr -nohex -nodec $out_dir/$top.v
