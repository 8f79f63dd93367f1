// ============================================================================
// epc_lane_sync_checker.sv : lane frame sync against a reference machine
// ============================================================================

module epc_lane_sync_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] phy_data_i,
    input logic        phy_valid_i,
    input logic        spy_play_sel_i,
    input logic        spy_play_valid_i,
    input logic [31:0] spy_play_data_i,
    input logic        cfg_force_hunt_i,
    input logic        rx_buf_we_o,
    input logic        rx_tag_we_o,
    input logic [ 1:0] rx_sync_state_o,
    input logic        rx_lock_loss_o
);

  localparam logic [1:0] LOCKED = 2'd2;

  // --------------------------------------------------------------------------
  // Reference machine
  // --------------------------------------------------------------------------
  logic [1:0] ref_state;
  logic       ref_loss;

  epc_ref_lane_sync u_reference (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_data_i      (phy_data_i),
      .phy_valid_i     (phy_valid_i),
      .spy_play_sel_i  (spy_play_sel_i),
      .spy_play_valid_i(spy_play_valid_i),
      .spy_play_data_i (spy_play_data_i),
      .cfg_force_hunt_i(cfg_force_hunt_i),
      .ref_state_o     (ref_state),
      .ref_loss_o      (ref_loss)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_sync_state :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sync_state_o == ref_state);

  a_lock_loss :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lock_loss_o == ref_loss);

  a_writes_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_buf_we_o || rx_tag_we_o |-> ref_state == LOCKED);

endmodule

bind epc_lane_rx epc_lane_sync_checker u_lane_sync_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .phy_data_i      (phy_data_i),
    .phy_valid_i     (phy_valid_i),
    .spy_play_sel_i  (spy_play_sel_i),
    .spy_play_valid_i(spy_play_valid_i),
    .spy_play_data_i (spy_play_data_i),
    .cfg_force_hunt_i(cfg_force_hunt_i),
    .rx_buf_we_o     (rx_buf_we_o),
    .rx_tag_we_o     (rx_tag_we_o),
    .rx_sync_state_o (rx_sync_state_o),
    .rx_lock_loss_o  (rx_lock_loss_o)
);
