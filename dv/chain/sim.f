// ============================================================================
// sim.f : chain testbench sources
// ============================================================================
-f rtl/epc_top.f
dv/chain/epc_chain_link.sv
dv/chain/epc_chain.sv
--top-module epc_chain
