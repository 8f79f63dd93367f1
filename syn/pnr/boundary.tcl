# ============================================================================
# boundary.tcl : elaborate epc_top with every unit kept whole
# ============================================================================

yosys -import

if {![info exists ::env(FLOW_HOME)]} {
    error "FLOW_HOME is not set"
}
set nldm_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# RAM macros
foreach macro {fakeregfile_128x64 fakeregfile_32x46 fakeram7_256x34 fakeram7_256x256
               fakeram_256x128} {
    read_liberty -lib $nldm_dir/$macro.lib
}

read_slang -DEPC_ASAP7 --keep-hierarchy -f rtl/epc_top.f --top epc_top
hierarchy -top epc_top

# Units stay modules of their own, their submodules are flattened into them
setattr -set keep_hierarchy 1 epc_top/t:epc_*
flatten
yosys proc
opt_expr
opt_clean
write_json $::env(BOUNDARY_JSON)
