// ============================================================================
// epc_cfg_setup_checker.sv : setup register copy assertions
// ============================================================================

module epc_cfg_setup_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] cfg_orbit_len_o,
    input logic [311:0] cfg_orbit_copies_o
);

  // The spy's copy (25) shows a write in its own cycle, the others after it.
  a_orbit_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_orbit_copies_o[299:0] == {25{cfg_orbit_len_o}});

  a_orbit_spy_copy :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> $past(
      cfg_orbit_copies_o[311:300]
  ) == cfg_orbit_len_o);

endmodule

bind epc_cfg_setup epc_cfg_setup_checker u_cfg_setup_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_orbit_len_o   (cfg_orbit_len_o),
    .cfg_orbit_copies_o(cfg_orbit_copies_o)
);
