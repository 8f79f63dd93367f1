# ============================================================================
# keep.tcl : keep attribute from copied registers onto their flops
# ============================================================================

# The slang frontend puts a register's keep attribute on its wire only, so
# synthesis would merge the copies that the RTL keeps apart on purpose.
setattr -set keep 1 a:keep {%ci1:+[Q]} c:* %i
