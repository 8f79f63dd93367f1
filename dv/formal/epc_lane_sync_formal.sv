// ============================================================================
// epc_lane_sync_formal.sv : lane receiver frame sync against its rules
// ============================================================================

module epc_lane_sync_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] phy_data_i,
    input logic        phy_valid_i,
    input logic [11:0] bxt_bx_i,
    input logic [ 3:0] bxt_phase_i,
    input logic [ 3:0] bxt_offset_i,
    input logic [11:0] bxt_main_bx_i,
    input logic [ 4:0] bxt_main_seq_i,
    input logic [11:0] cfg_orbit_len_i,
    input logic [15:0] cfg_latency_i,
    input logic        cfg_force_hunt_i,
    input logic        cfg_flush_i,
    input logic [ 2:0] cfg_cnt_clear_i
);

  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] CONFIRM = 2'd1;
  localparam logic [1:0] LOCKED = 2'd2;

  // --------------------------------------------------------------------------
  // Reset at the start only
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    assume (rst_n == !init_q);
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic        buf_we;
  logic [ 6:0] buf_waddr;
  logic [63:0] buf_wdata;
  logic        tag_we;
  logic [ 4:0] tag_waddr;
  logic [45:0] tag_wdata;
  logic [31:0] slot_valid;
  logic [ 1:0] sync_state;
  logic [15:0] last_latency;
  logic [15:0] cnt_crc;
  logic [15:0] cnt_bx;
  logic [15:0] cnt_lock;
  logic        lock_loss;

  epc_lane_rx u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .phy_data_i       (phy_data_i),
      .phy_valid_i      (phy_valid_i),
      .bxt_bx_i         (bxt_bx_i),
      .bxt_phase_i      (bxt_phase_i),
      .bxt_offset_i     (bxt_offset_i),
      .bxt_main_bx_i    (bxt_main_bx_i),
      .bxt_main_seq_i   (bxt_main_seq_i),
      .cfg_orbit_len_i  (cfg_orbit_len_i),
      .cfg_latency_i    (cfg_latency_i),
      .cfg_force_hunt_i (cfg_force_hunt_i),
      .cfg_flush_i      (cfg_flush_i),
      .cfg_cnt_clear_i  (cfg_cnt_clear_i),
      .spy_play_sel_i   (1'b0),
      .spy_play_valid_i (1'b0),
      .spy_play_data_i  (32'd0),
      .rx_buf_we_o      (buf_we),
      .rx_buf_waddr_o   (buf_waddr),
      .rx_buf_wdata_o   (buf_wdata),
      .rx_tag_we_o      (tag_we),
      .rx_tag_waddr_o   (tag_waddr),
      .rx_tag_wdata_o   (tag_wdata),
      .rx_slot_valid_o  (slot_valid),
      .rx_sync_state_o  (sync_state),
      .rx_last_latency_o(last_latency),
      .rx_cnt_crc_o     (cnt_crc),
      .rx_cnt_bx_o      (cnt_bx),
      .rx_cnt_lock_o    (cnt_lock),
      .rx_lock_loss_o   (lock_loss)
  );

  // --------------------------------------------------------------------------
  // Reference frame sync
  // --------------------------------------------------------------------------
  logic [1:0] state_q;
  logic       loss_q;

  epc_ref_lane_sync u_reference (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_data_i      (phy_data_i),
      .phy_valid_i     (phy_valid_i),
      .spy_play_sel_i  (1'b0),
      .spy_play_valid_i(1'b0),
      .spy_play_data_i (32'd0),
      .cfg_force_hunt_i(cfg_force_hunt_i),
      .ref_state_o     (state_q),
      .ref_loss_o      (loss_q)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The reference and the unit hold the same word position, running CRC and
  // miss count. k-induction needs these as lemmas, because a position that
  // differs while locked is seen only after four missed markers.
  always_comb begin
    if (rst_n) begin
      l_pos : assert (state_q == HUNT || u_dut.rx_pos_q == u_reference.pos_q);
      l_crc :
      assert (state_q != CONFIRM || u_reference.pos_q == 4'd0 ||
              u_dut.rx_crc_q == u_reference.crc_q);
      l_second : assert (state_q != CONFIRM || u_dut.rx_second_q == u_reference.second_q);
      l_miss : assert (state_q != LOCKED || u_dut.rx_miss_q == u_reference.miss_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      a_sync_state : assert (sync_state == state_q);
      a_lock_loss : assert (lock_loss == loss_q);
      a_writes_locked : assert (!(buf_we || tag_we) || state_q == LOCKED);
    end
  end

  // frame accepted with a good CRC
  always_comb begin
    if (rst_n) c_slot_valid : cover (slot_valid != 32'd0);
  end

endmodule
