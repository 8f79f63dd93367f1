// ============================================================================
// epc_cfg.v : configuration registers, banks and commit
// ============================================================================

module epc_cfg (
    input  wire          clk,
    input  wire          rst_n,
    // APB4 slave
    input  wire          apb_psel_i,
    input  wire          apb_penable_i,
    input  wire          apb_pwrite_i,
    input  wire [  15:0] apb_paddr_i,
    input  wire [  31:0] apb_pwdata_i,
    input  wire [   3:0] apb_pstrb_i,
    // Protection attributes are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  31:0] apb_prdata_o,
    output wire          apb_pready_o,
    output wire          apb_pslverr_o,
    output wire          irq_o,
    // setup registers and pulses
    output wire [ 311:0] cfg_orbit_copies_o,
    output wire [  11:0] cfg_bcr_offset_o,
    output wire [   4:0] cfg_h_left_o,
    output wire [   4:0] cfg_h_down_o,
    output wire [   4:0] cfg_align_o,
    output wire [   3:0] cfg_release_phase_o,
    output wire [ 383:0] cfg_lane_latency_o,
    output wire          cfg_setup_moved_o,
    output wire [  23:0] cfg_force_hunt_o,
    output wire [  95:0] cfg_cnt_clear_o,
    output wire          cfg_failover_clear_o,
    // banked configuration, both banks
    output wire [   3:0] cfg_chip_mode_o,
    output wire [   1:0] cfg_cluster3_o,
    output wire [   1:0] cfg_erase_o,
    output wire [   1:0] cfg_polarity_o,
    output wire [   1:0] cfg_failover_en_o,
    output wire [  11:0] cfg_fraction_o,
    output wire [  47:0] cfg_lane_enable_o,
    output wire [   9:0] cfg_spare_lane_o,
    output wire [   1:0] cfg_spare_en_o,
    output wire [  39:0] cfg_out_lane_id_o,
    output wire [  31:0] cfg_source_kind_o,
    output wire [  89:0] cfg_sel_slot_o,
    output wire [   1:0] cfg_pi0_enable_o,
    output wire [  19:0] cfg_pi0_min_et_o,
    output wire [  61:0] cfg_pi0_mass_lo_o,
    output wire [  61:0] cfg_pi0_mass_hi_o,
    output wire [ 239:0] cfg_remap_o,
    output wire [1535:0] cfg_route_o,
    output wire [1023:0] cfg_join_right_o,
    output wire [1023:0] cfg_join_up_o,
    output wire [1535:0] cfg_pid_lut_o,
    // crossing timeline
    input  wire [   3:0] bxt_offset_i,
    input  wire [  11:0] bxt_left_bx_i,
    input  wire [   4:0] bxt_left_seq_i,
    input  wire [   4:0] bxt_down_seq_i,
    input  wire [   4:0] bxt_main_seq_i,
    input  wire          bxt_bcr_error_i,
    input  wire          bxt_synced_i,
    // epochs
    output wire [   3:0] cfg_left_epoch_o,
    output wire [   3:0] cfg_down_epoch_o,
    output wire [   3:0] cfg_main_epoch_o,
    input  wire [   3:0] frm_out_epoch_i,
    // status sources
    input  wire [  47:0] rx_sync_state_i,
    input  wire [ 383:0] rx_last_latency_i,
    input  wire [ 383:0] rx_cnt_crc_i,
    input  wire [ 383:0] rx_cnt_bx_i,
    input  wire [ 383:0] rx_cnt_lock_i,
    input  wire [  23:0] rx_lock_loss_i,
    input  wire [ 383:0] aln_cnt_failover_i,
    input  wire          pid_parity_err_i,
    input  wire          pid_parity_bank_i,
    input  wire [   7:0] pid_parity_addr_i,
    input  wire          hcb_parity_err_i,
    input  wire [   1:0] hcb_parity_slot_i,
    input  wire          hcb_parity_bank_i,
    input  wire [   6:0] hcb_parity_row_i,
    // external window
    output wire          cfg_ext_req_o,
    output wire          cfg_ext_write_o,
    output wire [  13:0] cfg_ext_addr_o,
    output wire          cfg_ext_bank_o,
    output wire [  31:0] cfg_ext_wdata_o,
    output wire [   3:0] cfg_ext_strb_o,
    output wire          cfg_ext_wr_allow_o,
    output wire          cfg_ext_parity_inject_o,
    input  wire          ext_ready_i,
    input  wire [  31:0] ext_rdata_i,
    input  wire          ext_err_i
);

  `include "epc_regs.vh"


  // --------------------------------------------------------------------------
  // Internal buses
  // --------------------------------------------------------------------------
  wire [13:0] cfg_rd_addr;
  wire [31:0] cfg_set_rdata;
  wire [31:0] cfg_bank_rdata;
  wire cfg_wr_en;
  wire cfg_wr_fired;
  wire [13:0] cfg_wr_addr;
  wire [31:0] cfg_wr_data;
  wire [31:0] cfg_wr_bits;
  wire [3:0] cfg_wr_strb;
  wire [11:0] cfg_orbit_len;

  wire cfg_armed;
  wire cfg_delay_moved;
  wire cfg_shadow_free;
  wire [3:0] cfg_epoch;
  wire cfg_commit_fire;
  wire cfg_arm;
  wire cfg_disarm;
  wire cfg_parity_inject;
  wire cfg_parity_pending;
  wire [11:0] cfg_commit_bx;
  wire cfg_hlut_written;

  // --------------------------------------------------------------------------
  // LUT parity errors, lowest LUT code first
  // --------------------------------------------------------------------------
  wire lut_parity_err = pid_parity_err_i | hcb_parity_err_i;
  wire [ 2:0] lut_parity_code = pid_parity_err_i ? EPC_LUT_PID :
      EPC_LUT_HCAL0 + {1'b0, hcb_parity_slot_i};
  wire lut_parity_bank = pid_parity_err_i ? pid_parity_bank_i : hcb_parity_bank_i;
  wire [7:0] lut_parity_addr = pid_parity_err_i ? pid_parity_addr_i : {1'b0, hcb_parity_row_i};

  assign cfg_ext_parity_inject_o = cfg_parity_pending;

  // --------------------------------------------------------------------------
  // APB slave
  // --------------------------------------------------------------------------
  epc_cfg_apb u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .cfg_rd_addr_o     (cfg_rd_addr),
      .cfg_set_rdata_i   (cfg_set_rdata),
      .cfg_bank_rdata_i  (cfg_bank_rdata),
      .cfg_armed_i       (cfg_armed),
      .cfg_shadow_free_i (cfg_shadow_free),
      .cfg_commit_fire_i (cfg_commit_fire),
      .cfg_orbit_len_i   (cfg_orbit_len),
      .cfg_bcr_offset_i  (cfg_bcr_offset_o),
      .cfg_commit_bx_i   (cfg_commit_bx),
      .cfg_active_bank_i (cfg_epoch[0]),
      .cfg_wr_en_o       (cfg_wr_en),
      .cfg_wr_fired_o    (cfg_wr_fired),
      .cfg_wr_addr_o     (cfg_wr_addr),
      .cfg_wr_data_o     (cfg_wr_data),
      .cfg_wr_bits_o     (cfg_wr_bits),
      .cfg_wr_strb_o     (cfg_wr_strb),
      .cfg_ext_req_o     (cfg_ext_req_o),
      .cfg_ext_write_o   (cfg_ext_write_o),
      .cfg_ext_addr_o    (cfg_ext_addr_o),
      .cfg_ext_bank_o    (cfg_ext_bank_o),
      .cfg_ext_wdata_o   (cfg_ext_wdata_o),
      .cfg_ext_strb_o    (cfg_ext_strb_o),
      .cfg_ext_wr_allow_o(cfg_ext_wr_allow_o),
      .cfg_hlut_written_o(cfg_hlut_written),
      .ext_ready_i       (ext_ready_i),
      .ext_rdata_i       (ext_rdata_i),
      .ext_err_i         (ext_err_i)
  );

  // --------------------------------------------------------------------------
  // Setup, control and status registers
  // --------------------------------------------------------------------------
  epc_cfg_setup u_setup (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_rd_addr_i       (cfg_rd_addr),
      .cfg_rd_data_o       (cfg_set_rdata),
      .cfg_wr_en_i         (cfg_wr_en),
      .cfg_wr_fired_i      (cfg_wr_fired),
      .cfg_wr_addr_i       (cfg_wr_addr),
      .cfg_wr_data_i       (cfg_wr_data),
      .cfg_wr_bits_i       (cfg_wr_bits),
      .cfg_armed_i         (cfg_armed),
      .cfg_shadow_free_i   (cfg_shadow_free),
      .cfg_epoch_i         (cfg_epoch),
      .cfg_commit_fire_i   (cfg_commit_fire),
      .cfg_parity_pending_i(cfg_parity_pending),
      .cfg_arm_o           (cfg_arm),
      .cfg_disarm_o        (cfg_disarm),
      .cfg_parity_inject_o (cfg_parity_inject),
      .cfg_commit_bx_o     (cfg_commit_bx),
      .cfg_orbit_len_o     (cfg_orbit_len),
      .cfg_orbit_copies_o  (cfg_orbit_copies_o),
      .cfg_bcr_offset_o    (cfg_bcr_offset_o),
      .cfg_h_left_o        (cfg_h_left_o),
      .cfg_h_down_o        (cfg_h_down_o),
      .cfg_align_o         (cfg_align_o),
      .cfg_release_phase_o (cfg_release_phase_o),
      .cfg_lane_latency_o  (cfg_lane_latency_o),
      .cfg_setup_moved_o   (cfg_setup_moved_o),
      .cfg_delay_moved_o   (cfg_delay_moved),
      .cfg_force_hunt_o    (cfg_force_hunt_o),
      .cfg_cnt_clear_o     (cfg_cnt_clear_o),
      .cfg_failover_clear_o(cfg_failover_clear_o),
      .irq_o               (irq_o),
      .bxt_bcr_error_i     (bxt_bcr_error_i),
      .bxt_synced_i        (bxt_synced_i),
      .frm_out_epoch_i     (frm_out_epoch_i),
      .rx_sync_state_i     (rx_sync_state_i),
      .rx_last_latency_i   (rx_last_latency_i),
      .rx_cnt_crc_i        (rx_cnt_crc_i),
      .rx_cnt_bx_i         (rx_cnt_bx_i),
      .rx_cnt_lock_i       (rx_cnt_lock_i),
      .rx_lock_loss_i      (rx_lock_loss_i),
      .aln_cnt_failover_i  (aln_cnt_failover_i),
      .lut_parity_err_i    (lut_parity_err),
      .lut_parity_code_i   (lut_parity_code),
      .lut_parity_bank_i   (lut_parity_bank),
      .lut_parity_addr_i   (lut_parity_addr)
  );

  // --------------------------------------------------------------------------
  // Banked configuration
  // --------------------------------------------------------------------------
  epc_cfg_bank u_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_rd_addr_i       (cfg_rd_addr),
      .cfg_rd_data_o       (cfg_bank_rdata),
      .cfg_wr_en_i         (cfg_wr_en),
      .cfg_wr_addr_i       (cfg_wr_addr),
      .cfg_wr_data_i       (cfg_wr_data),
      .cfg_wr_strb_i       (cfg_wr_strb),
      .cfg_active_bank_i   (cfg_epoch[0]),
      .cfg_parity_inject_i (cfg_parity_inject),
      .cfg_hlut_written_i  (cfg_hlut_written),
      .cfg_parity_pending_o(cfg_parity_pending),
      .cfg_chip_mode_o     (cfg_chip_mode_o),
      .cfg_cluster3_o      (cfg_cluster3_o),
      .cfg_erase_o         (cfg_erase_o),
      .cfg_polarity_o      (cfg_polarity_o),
      .cfg_failover_en_o   (cfg_failover_en_o),
      .cfg_fraction_o      (cfg_fraction_o),
      .cfg_lane_enable_o   (cfg_lane_enable_o),
      .cfg_spare_lane_o    (cfg_spare_lane_o),
      .cfg_spare_en_o      (cfg_spare_en_o),
      .cfg_out_lane_id_o   (cfg_out_lane_id_o),
      .cfg_source_kind_o   (cfg_source_kind_o),
      .cfg_sel_slot_o      (cfg_sel_slot_o),
      .cfg_pi0_enable_o    (cfg_pi0_enable_o),
      .cfg_pi0_min_et_o    (cfg_pi0_min_et_o),
      .cfg_pi0_mass_lo_o   (cfg_pi0_mass_lo_o),
      .cfg_pi0_mass_hi_o   (cfg_pi0_mass_hi_o),
      .cfg_remap_o         (cfg_remap_o),
      .cfg_route_o         (cfg_route_o),
      .cfg_join_right_o    (cfg_join_right_o),
      .cfg_join_up_o       (cfg_join_up_o),
      .cfg_pid_lut_o       (cfg_pid_lut_o)
  );

  // --------------------------------------------------------------------------
  // Commit and epoch
  // --------------------------------------------------------------------------
  epc_cfg_commit u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_arm_i        (cfg_arm),
      .cfg_disarm_i     (cfg_disarm),
      .cfg_commit_bx_i  (cfg_commit_bx),
      .bxt_offset_i     (bxt_offset_i),
      .bxt_left_bx_i    (bxt_left_bx_i),
      .bxt_left_seq_i   (bxt_left_seq_i),
      .bxt_down_seq_i   (bxt_down_seq_i),
      .bxt_main_seq_i   (bxt_main_seq_i),
      .frm_out_epoch_i  (frm_out_epoch_i),
      .cfg_delay_moved_i(cfg_delay_moved),
      .cfg_armed_o      (cfg_armed),
      .cfg_shadow_free_o(cfg_shadow_free),
      .cfg_epoch_o      (cfg_epoch),
      .cfg_commit_fire_o(cfg_commit_fire),
      .cfg_left_epoch_o (cfg_left_epoch_o),
      .cfg_down_epoch_o (cfg_down_epoch_o),
      .cfg_main_epoch_o (cfg_main_epoch_o)
  );

endmodule
