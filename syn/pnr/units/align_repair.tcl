# ============================================================================
# align_repair.tcl : hold buffer budget and placement reach of the aligner
# ============================================================================
# Hold repair may insert buffers up to 40 % of the instances, twice the
# flow's cap, because the register-file pins once needed more than 20 %. The
# falling-edge write stage keeps the need to a few per cent.
if {[info commands repair_timing_helper_default] eq ""} {
  rename repair_timing_helper repair_timing_helper_default
  proc repair_timing_helper { args } {
    repair_timing_helper_default {*}$args -max_buffer_percent 40
  }
}

# Cells in the channels between register files can find no site within the
# default reach of legalization (220 hold buffers did once), so every later
# legalization may move a cell up to 60 um.
if {[info commands detailed_placement_default] eq ""} {
  rename detailed_placement detailed_placement_default
  proc detailed_placement { args } {
    detailed_placement_default -max_displacement {60 60} {*}$args
  }
}
