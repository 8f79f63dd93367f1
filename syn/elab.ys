# ============================================================================
# elab.ys : structural elaboration checks
# ============================================================================

read_slang -f rtl/epc_top.f --top epc_top
hierarchy -check -top epc_top
proc
flatten

# latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# loops, undriven and multiply driven nets
# Module-level loop variables shared by several always blocks show up as
# unused multiply driven nets, so unused logic is removed first.
opt_clean
check -assert
