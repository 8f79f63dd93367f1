// ============================================================================
// epc_cfg_setup_checker.sv : setup register copy assertions
// ============================================================================

module epc_cfg_setup_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] cfg_orbit_len_o,
    input logic [311:0] cfg_orbit_copies_o
);

  a_orbit_copies :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_orbit_copies_o == {26{cfg_orbit_len_o}});

endmodule

bind epc_cfg_setup epc_cfg_setup_checker u_cfg_setup_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_orbit_len_o   (cfg_orbit_len_o),
    .cfg_orbit_copies_o(cfg_orbit_copies_o)
);
