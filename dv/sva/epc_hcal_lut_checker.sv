// ============================================================================
// epc_hcal_lut_checker.sv : HCAL match LUT RAM port and window checks
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_hcal_lut_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] hcb_lookup_h3,
    input logic [31:0] hcb_lookup_addr_h3,
    input logic [ 3:0] lut_ce,
    input logic [ 3:0] lut_we,
    input logic [31:0] lut_addr,
    input logic        win_ram_read,
    input logic        win_ram_write,
    input logic [ 1:0] win_slot,
    input logic        cfg_ext_req_i,
    input logic        cfg_ext_wr_allow_i,
    input logic        hcb_ext_ready_o
);

  localparam int SLOTS = 4;
  localparam int AW = 8;

  // --------------------------------------------------------------------------
  // Lookups own their RAM
  // --------------------------------------------------------------------------
  for (genvar ram = 0; ram < SLOTS; ram++) begin : g_ram
    a_lookup_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        hcb_lookup_h3[ram] |->
        lut_ce[ram] && !lut_we[ram] && lut_addr[ram*AW+:AW] == hcb_lookup_addr_h3[ram*AW+:AW])
    else $error("hcal lut: lookup in slot %0d not read as issued", ram);

    a_window_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        (win_ram_read || win_ram_write) && win_slot == ram |-> !hcb_lookup_h3[ram])
    else $error("hcal lut: window access in a lookup cycle of slot %0d", ram);

    a_write_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) lut_we[ram] |-> cfg_ext_wr_allow_i)
    else $error("hcal lut: slot %0d written against the shadow bank rules", ram);

    a_write_from_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        lut_we[ram] |-> win_ram_write && win_slot == ram)
    else $error("hcal lut: slot %0d written outside a window access", ram);

    a_one_operation :
    assert property (@(posedge clk) disable iff (!rst_n) lut_we[ram] |-> lut_ce[ram])
    else $error("hcal lut: write without chip enable in slot %0d", ram);
  end

  a_window_one_ram :
  assert property (@(posedge clk) disable iff (!rst_n) !(win_ram_read && win_ram_write))
  else $error("hcal lut: window read and write in one cycle");

  // --------------------------------------------------------------------------
  // Window handshake
  // --------------------------------------------------------------------------
  logic answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answered_q <= 1'b0;
    else if (!cfg_ext_req_i) answered_q <= 1'b0;
    else if (hcb_ext_ready_o) answered_q <= 1'b1;
  end

  a_ready_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) hcb_ext_ready_o |-> cfg_ext_req_i)
  else $error("hcal lut: ready without a request");

  a_ready_once :
  assert property (@(posedge clk) disable iff (!rst_n) hcb_ext_ready_o |-> !answered_q)
  else $error("hcal lut: one request answered twice");

  a_operation_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_ram_read || win_ram_write |-> cfg_ext_req_i && !answered_q)
  else $error("hcal lut: RAM access without an open request");

  cover property (@(posedge clk) disable iff (!rst_n) cfg_ext_req_i && |hcb_lookup_h3);

endmodule

bind epc_hcal_lut epc_hcal_lut_checker u_hcal_lut_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .hcb_lookup_h3     (hcb_lookup_h3),
    .hcb_lookup_addr_h3(hcb_lookup_addr_h3),
    .lut_ce            (lut_ce),
    .lut_we            (lut_we),
    .lut_addr          (lut_addr),
    .win_ram_read      (win_ram_read),
    .win_ram_write     (win_ram_write),
    .win_slot          (win_slot),
    .cfg_ext_req_i     (cfg_ext_req_i),
    .cfg_ext_wr_allow_i(cfg_ext_wr_allow_i),
    .hcb_ext_ready_o   (hcb_ext_ready_o)
);

/* verilator lint_on SYNCASYNCNET */
