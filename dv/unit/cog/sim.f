// ============================================================================
// sim.f : position refinement testbench sources
// ============================================================================
+incdir+rtl/include
rtl/pid/epc_cog.v
dv/sva/epc_cog_checker.sv
dv/unit/cog/epc_cog_unit.sv
--top-module epc_cog_unit
