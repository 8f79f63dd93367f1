// ============================================================================
// hcal.f : HCAL combiner sources
// ============================================================================
rtl/hcal/epc_hcal_lut.v
rtl/hcal/epc_hcal_comb.v
