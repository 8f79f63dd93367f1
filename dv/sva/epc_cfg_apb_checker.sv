// ============================================================================
// epc_cfg_apb_checker.sv : APB slave window handshake and write rules
// ============================================================================

module epc_cfg_apb_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    // Bits 1:0 of the address are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] apb_paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        apb_pready_o,
    input logic        apb_pslverr_o,
    input logic        cfg_armed_i,
    input logic        cfg_shadow_free_i,
    input logic        cfg_commit_fire_i,
    input logic        cfg_wr_en_o,
    input logic        cfg_wr_fired_o,
    input logic [13:0] cfg_wr_addr_o,
    // only the ARM bit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] cfg_wr_bits_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        cfg_ext_req_o,
    input logic        cfg_ext_write_o,
    input logic [13:0] cfg_ext_addr_o,
    input logic        cfg_ext_bank_o,
    input logic [31:0] cfg_ext_wdata_o,
    input logic [ 3:0] cfg_ext_strb_o,
    input logic        cfg_hlut_written_o,
    input logic        ext_ready_i
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [13:0] WORD_CONTROL = 14'h0002;
  localparam logic [13:0] WORD_COMMIT_BX = 14'h0004;
  localparam logic [13:0] WORD_DELAY = 14'h0007;

  wire access_phase = apb_psel_i && apb_penable_i;
  wire [15:0] word_addr = {apb_paddr_i[15:2], 2'b00};
  wire wr_taken = cfg_wr_en_o && !cfg_wr_fired_o;
  wire in_shadow_bank = word_addr >= 16'h1000 && word_addr < 16'h1400;
  wire        read_only = word_addr == 16'h0000 || word_addr == 16'h0004 ||
                          word_addr == 16'h000C || (word_addr >= 16'h2000 && word_addr < 16'h2400);

  // --------------------------------------------------------------------------
  // External window
  // --------------------------------------------------------------------------
  a_window_in_access :
  assert property (cfg_ext_req_o |-> access_phase && !$past(!access_phase));

  a_window_done :
  assert property (cfg_ext_req_o && ext_ready_i |=> apb_pready_o && !cfg_ext_req_o);

  a_window_held :
  assert property (cfg_ext_req_o && !ext_ready_i |=> cfg_ext_req_o && !apb_pready_o && $stable(
      cfg_ext_write_o
  ) && $stable(
      cfg_ext_addr_o
  ) && $stable(
      cfg_ext_bank_o
  ) && $stable(
      cfg_ext_wdata_o
  ) && $stable(
      cfg_ext_strb_o
  ));

  a_window_hlut_bank :
  assert property (cfg_hlut_written_o |-> !cfg_armed_i && cfg_shadow_free_i);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  a_write_completes :
  assert property (wr_taken |-> apb_pready_o && !apb_pslverr_o && apb_pwrite_i);

  a_fired_refused :
  assert property (apb_pready_o && cfg_wr_fired_o |-> apb_pslverr_o);

  a_fired_control :
  assert property (cfg_wr_fired_o |-> cfg_wr_addr_o == WORD_CONTROL);

  a_shadow_free :
  assert property (cfg_wr_en_o && in_shadow_bank |-> !cfg_armed_i && cfg_shadow_free_i);

  // the register file rules that the commit proof assumes
  a_arm_free :
  assert property (wr_taken && cfg_wr_addr_o == WORD_CONTROL && cfg_wr_bits_o[0] |->
                   cfg_shadow_free_i && !cfg_commit_fire_i);

  a_commit_bx_idle :
  assert property (cfg_wr_en_o && cfg_wr_addr_o == WORD_COMMIT_BX |-> !cfg_armed_i);

  a_delay_free :
  assert property (cfg_wr_en_o && cfg_wr_addr_o == WORD_DELAY |-> !cfg_armed_i && cfg_shadow_free_i);

  a_read_only_refused :
  assert property (apb_pready_o && apb_pwrite_i && read_only |-> apb_pslverr_o);

endmodule

bind epc_cfg_apb epc_cfg_apb_checker u_cfg_apb_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_pwrite_i      (apb_pwrite_i),
    .apb_paddr_i       (apb_paddr_i),
    .apb_pready_o      (apb_pready_o),
    .apb_pslverr_o     (apb_pslverr_o),
    .cfg_armed_i       (cfg_armed_i),
    .cfg_shadow_free_i (cfg_shadow_free_i),
    .cfg_commit_fire_i (cfg_commit_fire_i),
    .cfg_wr_en_o       (cfg_wr_en_o),
    .cfg_wr_fired_o    (cfg_wr_fired_o),
    .cfg_wr_addr_o     (cfg_wr_addr_o),
    .cfg_wr_bits_o     (cfg_wr_bits_o),
    .cfg_ext_req_o     (cfg_ext_req_o),
    .cfg_ext_write_o   (cfg_ext_write_o),
    .cfg_ext_addr_o    (cfg_ext_addr_o),
    .cfg_ext_bank_o    (cfg_ext_bank_o),
    .cfg_ext_wdata_o   (cfg_ext_wdata_o),
    .cfg_ext_strb_o    (cfg_ext_strb_o),
    .cfg_hlut_written_o(cfg_hlut_written_o),
    .ext_ready_i       (ext_ready_i)
);
