// ============================================================================
// epc_top.v : Epicenter-L0CALO trigger processor top level
// ============================================================================

module epc_top (
    input  wire         clk,
    input  wire         rst_n,
    // link PHY lanes
    input  wire [767:0] phy_data,
    input  wire [ 23:0] phy_valid,
    input  wire         bcr,
    // APB4 slave
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 15:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output wire [ 31:0] apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr,
    // output lanes
    output wire [127:0] out_data,
    output wire [  3:0] out_valid,
    output wire         irq
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  localparam integer NL = EPC_NUM_LANES;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // Units and lane receivers take their reset from separate copy flops, so
  // that no reset net spans more than one unit boundary.
  localparam integer RST_UNITS = 15;

  wire          rst_bx_timer_n;
  wire          rst_align_n;
  wire          rst_halo_tx_n;
  wire          rst_tower_n;
  wire          rst_cluster_n;
  wire          rst_maxfind_n;
  wire          rst_cog_n;
  wire          rst_pid_n;
  wire          rst_pi0_n;
  wire          rst_topn_n;
  wire          rst_hcal_comb_n;
  wire          rst_out_framer_n;
  wire          rst_cfg_n;
  wire          rst_spy_n;
  wire          rst_monitor_n;
  wire [NL-1:0] rst_lane_rx_n;

  epc_reset_sync #(
      .COPIES(RST_UNITS + NL)
  ) u_reset_sync (
      .clk(clk),
      .rst_n_i(rst_n),
      .rst_n_o({
        rst_lane_rx_n,
        rst_monitor_n,
        rst_spy_n,
        rst_cfg_n,
        rst_out_framer_n,
        rst_hcal_comb_n,
        rst_topn_n,
        rst_pi0_n,
        rst_pid_n,
        rst_cog_n,
        rst_maxfind_n,
        rst_cluster_n,
        rst_tower_n,
        rst_halo_tx_n,
        rst_align_n,
        rst_bx_timer_n
      })
  );

  // --------------------------------------------------------------------------
  // Configuration outputs
  // --------------------------------------------------------------------------
  wire [           311:0] cfg_orbit_copies;
  wire [            11:0] cfg_bcr_offset;
  wire [             4:0] cfg_h_left;
  wire [             4:0] cfg_h_down;
  wire [             4:0] cfg_align;
  wire [             3:0] cfg_release_phase;
  wire [NL*EPC_LAT_W-1:0] cfg_lane_latency;
  wire                    cfg_setup_moved;
  wire [          NL-1:0] cfg_force_hunt;

  wire [             3:0] cfg_chip_mode;
  wire [             1:0] cfg_cluster3;
  wire [             1:0] cfg_erase;
  wire [             1:0] cfg_polarity;
  wire [            11:0] cfg_fraction;
  wire [        2*NL-1:0] cfg_lane_enable;
  wire [            39:0] cfg_out_lane_id;
  wire [            31:0] cfg_source_kind;
  wire [            89:0] cfg_sel_slot;
  wire [             1:0] cfg_pi0_enable;
  wire [            19:0] cfg_pi0_min_et;
  wire [            61:0] cfg_pi0_mass_lo;
  wire [            61:0] cfg_pi0_mass_hi;
  wire [      2*NL*5-1:0] cfg_remap;
  wire [          1023:0] cfg_join_right;
  wire [          1023:0] cfg_join_up;
  wire [          1535:0] cfg_pid_lut;

  wire [       2*768-1:0] cfg_route;
  wire                    cfg_failover_clear;
  wire [             1:0] cfg_failover_en;
  wire [             9:0] cfg_spare_lane;
  wire [             1:0] cfg_spare_en;
  wire [        NL*4-1:0] cfg_cnt_clear;
  wire [          NL-1:0] cfg_failover_cnt_clear;

  wire [             3:0] cfg_left_epoch;
  wire [             3:0] cfg_down_epoch;
  wire [             3:0] cfg_main_epoch;

  // --------------------------------------------------------------------------
  // Crossing timeline
  // --------------------------------------------------------------------------
  wire [             3:0] bxt_phase;
  wire [            11:0] bxt_bx;
  wire [            15:0] bxt_aln_offsets;
  wire                    bxt_aln_odd;
  wire [             2:0] bxt_select;
  wire [            11:0] bxt_left_bx;
  wire [             4:0] bxt_left_seq;
  wire [            11:0] bxt_down_bx;
  wire [             4:0] bxt_down_seq;
  wire [            11:0] bxt_main_bx;
  wire [             4:0] bxt_main_seq;
  wire [             3:0] bxt_tag_re;
  wire [            19:0] bxt_tag_raddr;
  wire                    bxt_disturbed;
  wire                    bxt_discard;
  wire                    bxt_restart;
  wire                    bxt_bcr_error;
  wire                    bxt_synced;
  wire [             3:0] bxt_cfg_offset;
  wire [            11:0] bxt_cfg_left_bx;
  wire [             4:0] bxt_cfg_left_seq;
  wire [             4:0] bxt_cfg_down_seq;
  wire [             4:0] bxt_cfg_main_seq;
  wire [        NL*4-1:0] bxt_rx_phase;
  wire [       NL*12-1:0] bxt_rx_bx;
  wire [        NL*4-1:0] bxt_rx_offset;
  wire [       NL*12-1:0] bxt_rx_main_bx;
  wire [        NL*5-1:0] bxt_rx_main_seq;

  epc_bx_timer #(
      .RX_COPIES(NL)
  ) u_bx_timer (
      .clk                (clk),
      .rst_n              (rst_bx_timer_n),
      .bcr_i              (bcr),
      .cfg_orbit_len_i    (cfg_orbit_copies[EPC_ORBIT_TIMER*12+:12]),
      .cfg_bcr_offset_i   (cfg_bcr_offset),
      .cfg_h_left_i       (cfg_h_left),
      .cfg_h_down_i       (cfg_h_down),
      .cfg_align_i        (cfg_align),
      .cfg_release_phase_i(cfg_release_phase),
      .cfg_setup_moved_i  (cfg_setup_moved),
      .bxt_phase_o        (bxt_phase),
      .bxt_bx_o           (bxt_bx),
      .bxt_aln_offsets_o  (bxt_aln_offsets),
      .bxt_aln_odd_o      (bxt_aln_odd),
      .bxt_select_o       (bxt_select),
      .bxt_left_bx_o      (bxt_left_bx),
      .bxt_left_seq_o     (bxt_left_seq),
      .bxt_down_bx_o      (bxt_down_bx),
      .bxt_down_seq_o     (bxt_down_seq),
      .bxt_main_bx_o      (bxt_main_bx),
      .bxt_main_seq_o     (bxt_main_seq),
      .bxt_tag_re_o       (bxt_tag_re),
      .bxt_tag_raddr_o    (bxt_tag_raddr),
      .bxt_cfg_offset_o   (bxt_cfg_offset),
      .bxt_cfg_left_bx_o  (bxt_cfg_left_bx),
      .bxt_cfg_left_seq_o (bxt_cfg_left_seq),
      .bxt_cfg_down_seq_o (bxt_cfg_down_seq),
      .bxt_cfg_main_seq_o (bxt_cfg_main_seq),
      .bxt_rx_phase_o     (bxt_rx_phase),
      .bxt_rx_bx_o        (bxt_rx_bx),
      .bxt_rx_offset_o    (bxt_rx_offset),
      .bxt_rx_main_bx_o   (bxt_rx_main_bx),
      .bxt_rx_main_seq_o  (bxt_rx_main_seq),
      .bxt_disturbed_o    (bxt_disturbed),
      .bxt_discard_o      (bxt_discard),
      .bxt_restart_o      (bxt_restart),
      .bxt_bcr_error_o    (bxt_bcr_error),
      .bxt_synced_o       (bxt_synced)
  );

  // --------------------------------------------------------------------------
  // Lane receivers
  // --------------------------------------------------------------------------
  wire [               NL-1:0] rx_buf_we;
  wire [NL*EPC_BUF_ADDR_W-1:0] rx_buf_waddr;
  wire [     NL*EPC_BUF_W-1:0] rx_buf_wdata;
  wire [               NL-1:0] rx_tag_we;
  wire [NL*EPC_TAG_ADDR_W-1:0] rx_tag_waddr;
  wire [     NL*EPC_TAG_W-1:0] rx_tag_wdata;
  wire [     NL*EPC_SLOTS-1:0] rx_slot_valid;
  wire [             NL*2-1:0] rx_sync_state;
  wire [     NL*EPC_LAT_W-1:0] rx_last_latency;
  wire [     NL*EPC_CNT_W-1:0] rx_cnt_crc;
  wire [     NL*EPC_CNT_W-1:0] rx_cnt_bx;
  wire [     NL*EPC_CNT_W-1:0] rx_cnt_lock;
  wire [               NL-1:0] rx_lock_loss;
  wire [     NL*EPC_CNT_W-1:0] aln_cnt_failover;
  wire [               NL-1:0] spy_play_sel;
  wire [               NL-1:0] spy_play_valid;
  wire [    NL*EPC_WORD_W-1:0] spy_play_data;

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_rx
      epc_lane_rx u_lane_rx (
          .clk              (clk),
          .rst_n            (rst_lane_rx_n[lane]),
          .phy_data_i       (phy_data[lane*EPC_WORD_W+:EPC_WORD_W]),
          .phy_valid_i      (phy_valid[lane]),
          .spy_play_sel_i   (spy_play_sel[lane]),
          .spy_play_valid_i (spy_play_valid[lane]),
          .spy_play_data_i  (spy_play_data[lane*EPC_WORD_W+:EPC_WORD_W]),
          .bxt_bx_i         (bxt_rx_bx[lane*12+:12]),
          .bxt_phase_i      (bxt_rx_phase[lane*4+:4]),
          .bxt_offset_i     (bxt_rx_offset[lane*4+:4]),
          .bxt_main_bx_i    (bxt_rx_main_bx[lane*12+:12]),
          .bxt_main_seq_i   (bxt_rx_main_seq[lane*5+:5]),
          .cfg_orbit_len_i  (cfg_orbit_copies[lane*12+:12]),
          .cfg_latency_i    (cfg_lane_latency[lane*EPC_LAT_W+:EPC_LAT_W]),
          .cfg_force_hunt_i (cfg_force_hunt[lane]),
          .cfg_flush_i      (cfg_setup_moved),
          .cfg_cnt_clear_i  (cfg_cnt_clear[lane*4+:3]),
          .rx_buf_we_o      (rx_buf_we[lane]),
          .rx_buf_waddr_o   (rx_buf_waddr[lane*EPC_BUF_ADDR_W+:EPC_BUF_ADDR_W]),
          .rx_buf_wdata_o   (rx_buf_wdata[lane*EPC_BUF_W+:EPC_BUF_W]),
          .rx_tag_we_o      (rx_tag_we[lane]),
          .rx_tag_waddr_o   (rx_tag_waddr[lane*EPC_TAG_ADDR_W+:EPC_TAG_ADDR_W]),
          .rx_tag_wdata_o   (rx_tag_wdata[lane*EPC_TAG_W+:EPC_TAG_W]),
          .rx_slot_valid_o  (rx_slot_valid[lane*EPC_SLOTS+:EPC_SLOTS]),
          .rx_sync_state_o  (rx_sync_state[lane*2+:2]),
          .rx_last_latency_o(rx_last_latency[lane*EPC_LAT_W+:EPC_LAT_W]),
          .rx_cnt_crc_o     (rx_cnt_crc[lane*EPC_CNT_W+:EPC_CNT_W]),
          .rx_cnt_bx_o      (rx_cnt_bx[lane*EPC_CNT_W+:EPC_CNT_W]),
          .rx_cnt_lock_o    (rx_cnt_lock[lane*EPC_CNT_W+:EPC_CNT_W]),
          .rx_lock_loss_o   (rx_lock_loss[lane])
      );

      // bit 3 of each lane's clear pulses is the failover counter's
      assign cfg_failover_cnt_clear[lane] = cfg_cnt_clear[lane*4+3];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Delay buffers, remap and release
  // --------------------------------------------------------------------------
  wire                     aln_main_valid;
  wire [              2:0] aln_main_idx;
  wire [NL*EPC_WORD_W-1:0] aln_main_data;
  wire [             11:0] aln_main_bx;
  wire [              3:0] aln_main_epoch;
  wire                     aln_main_degraded;
  wire                     aln_left_valid;
  wire [              2:0] aln_left_idx;
  wire [             31:0] aln_left_data;
  wire [             11:0] aln_left_bx;
  wire [              3:0] aln_left_epoch;
  wire                     aln_left_degraded;
  wire                     aln_down_valid;
  wire [        17*32-1:0] aln_down_data;
  wire [             11:0] aln_down_bx;
  wire [              3:0] aln_down_epoch;
  wire                     aln_down_degraded;

  epc_align #(
      .LANES(NL)
  ) u_align (
      .clk                 (clk),
      .rst_n               (rst_align_n),
      .rx_buf_we_i         (rx_buf_we),
      .rx_buf_waddr_i      (rx_buf_waddr),
      .rx_buf_wdata_i      (rx_buf_wdata),
      .rx_tag_we_i         (rx_tag_we),
      .rx_tag_waddr_i      (rx_tag_waddr),
      .rx_tag_wdata_i      (rx_tag_wdata),
      .rx_slot_valid_i     (rx_slot_valid),
      .bxt_offsets_i       (bxt_aln_offsets),
      .bxt_odd_i           (bxt_aln_odd),
      .bxt_select_i        (bxt_select),
      .bxt_left_bx_i       (bxt_left_bx),
      .bxt_left_seq_i      (bxt_left_seq),
      .bxt_down_bx_i       (bxt_down_bx),
      .bxt_down_seq_i      (bxt_down_seq),
      .bxt_main_bx_i       (bxt_main_bx),
      .bxt_main_seq_i      (bxt_main_seq),
      .bxt_tag_re_i        (bxt_tag_re),
      .bxt_tag_raddr_i     (bxt_tag_raddr),
      .bxt_disturbed_i     (bxt_disturbed),
      .bxt_discard_i       (bxt_discard),
      .cfg_left_epoch_i    (cfg_left_epoch),
      .cfg_down_epoch_i    (cfg_down_epoch),
      .cfg_main_epoch_i    (cfg_main_epoch),
      .cfg_chip_mode_i     (cfg_chip_mode),
      .cfg_lane_enable_i   (cfg_lane_enable),
      .cfg_remap_i         (cfg_remap),
      .cfg_failover_en_i   (cfg_failover_en),
      .cfg_spare_lane_i    (cfg_spare_lane),
      .cfg_spare_en_i      (cfg_spare_en),
      .cfg_failover_clear_i(cfg_failover_clear),
      .cfg_cnt_clear_i     (cfg_failover_cnt_clear),
      .aln_cnt_failover_o  (aln_cnt_failover),
      .aln_main_valid_o    (aln_main_valid),
      .aln_main_idx_o      (aln_main_idx),
      .aln_main_data_o     (aln_main_data),
      .aln_main_bx_o       (aln_main_bx),
      .aln_main_epoch_o    (aln_main_epoch),
      .aln_main_degraded_o (aln_main_degraded),
      .aln_left_valid_o    (aln_left_valid),
      .aln_left_idx_o      (aln_left_idx),
      .aln_left_data_o     (aln_left_data),
      .aln_left_bx_o       (aln_left_bx),
      .aln_left_epoch_o    (aln_left_epoch),
      .aln_left_degraded_o (aln_left_degraded),
      .aln_down_valid_o    (aln_down_valid),
      .aln_down_data_o     (aln_down_data),
      .aln_down_bx_o       (aln_down_bx),
      .aln_down_epoch_o    (aln_down_epoch),
      .aln_down_degraded_o (aln_down_degraded)
  );

  // --------------------------------------------------------------------------
  // Halo transmitter
  // --------------------------------------------------------------------------
  wire         hal_left_valid;
  wire [255:0] hal_left_payload;
  wire [  2:0] hal_left_type;
  wire [ 11:0] hal_left_bx;
  wire [  3:0] hal_left_epoch;
  wire         hal_left_degraded;
  wire         hal_down_valid;
  wire [255:0] hal_down_payload;
  wire [  2:0] hal_down_type;
  wire [ 11:0] hal_down_bx;
  wire [  3:0] hal_down_epoch;
  wire         hal_down_degraded;

  epc_halo_tx u_halo_tx (
      .clk                (clk),
      .rst_n              (rst_halo_tx_n),
      .aln_left_valid_i   (aln_left_valid),
      .aln_left_idx_i     (aln_left_idx),
      .aln_left_data_i    (aln_left_data),
      .aln_left_bx_i      (aln_left_bx),
      .aln_left_epoch_i   (aln_left_epoch),
      .aln_left_degraded_i(aln_left_degraded),
      .aln_down_valid_i   (aln_down_valid),
      .aln_down_data_i    (aln_down_data),
      .aln_down_bx_i      (aln_down_bx),
      .aln_down_epoch_i   (aln_down_epoch),
      .aln_down_degraded_i(aln_down_degraded),
      .cfg_chip_mode_i    (cfg_chip_mode),
      .hal_left_valid_o   (hal_left_valid),
      .hal_left_payload_o (hal_left_payload),
      .hal_left_type_o    (hal_left_type),
      .hal_left_bx_o      (hal_left_bx),
      .hal_left_epoch_o   (hal_left_epoch),
      .hal_left_degraded_o(hal_left_degraded),
      .hal_down_valid_o   (hal_down_valid),
      .hal_down_payload_o (hal_down_payload),
      .hal_down_type_o    (hal_down_type),
      .hal_down_bx_o      (hal_down_bx),
      .hal_down_epoch_o   (hal_down_epoch),
      .hal_down_degraded_o(hal_down_degraded)
  );

  // --------------------------------------------------------------------------
  // Tower image
  // --------------------------------------------------------------------------
  wire                    twr_valid;
  wire [             2:0] twr_idx;
  wire [      6*17*8-1:0] twr_rows;
  wire [        5*16-1:0] twr_join_right;
  wire [        5*16-1:0] twr_join_up;
  wire [            11:0] twr_bx;
  wire [             3:0] twr_epoch;
  wire                    twr_degraded;
  wire                    twr_ps_valid;
  wire [EPC_PS_CELLS-1:0] twr_ps;
  wire [EPC_PS_CELLS-1:0] twr_bp;
  wire [            11:0] twr_ps_bx;

  epc_tower u_tower (
      .clk                (clk),
      .rst_n              (rst_tower_n),
      .aln_main_valid_i   (aln_main_valid),
      .aln_main_idx_i     (aln_main_idx),
      .aln_main_data_i    (aln_main_data),
      .aln_main_bx_i      (aln_main_bx),
      .aln_main_epoch_i   (aln_main_epoch),
      .aln_main_degraded_i(aln_main_degraded),
      .cfg_join_right_i   (cfg_join_right),
      .cfg_join_up_i      (cfg_join_up),
      .twr_valid_o        (twr_valid),
      .twr_idx_o          (twr_idx),
      .twr_rows_o         (twr_rows),
      .twr_join_right_o   (twr_join_right),
      .twr_join_up_o      (twr_join_up),
      .twr_bx_o           (twr_bx),
      .twr_epoch_o        (twr_epoch),
      .twr_degraded_o     (twr_degraded),
      .twr_ps_valid_o     (twr_ps_valid),
      .twr_ps_o           (twr_ps),
      .twr_bp_o           (twr_bp),
      .twr_ps_bx_o        (twr_ps_bx)
  );

  // --------------------------------------------------------------------------
  // Cluster former and maximum finder
  // --------------------------------------------------------------------------
  wire             clu_valid;
  wire [      2:0] clu_idx;
  wire [64*10-1:0] clu_et;
  wire [     63:0] clu_qual;
  wire [ 64*2-1:0] clu_quad;
  wire [64*12-1:0] clu_raw;
  wire [64*11-1:0] clu_dx;
  wire [64*11-1:0] clu_dy;
  wire [     11:0] clu_bx;
  wire [      3:0] clu_epoch;
  wire             clu_degraded;

  epc_cluster u_cluster (
      .clk             (clk),
      .rst_n           (rst_cluster_n),
      .twr_valid_i     (twr_valid),
      .twr_idx_i       (twr_idx),
      .twr_rows_i      (twr_rows),
      .twr_join_right_i(twr_join_right),
      .twr_join_up_i   (twr_join_up),
      .twr_bx_i        (twr_bx),
      .twr_epoch_i     (twr_epoch),
      .twr_degraded_i  (twr_degraded),
      .cfg_cluster3_i  (cfg_cluster3),
      .cfg_fraction_i  (cfg_fraction),
      .clu_valid_o     (clu_valid),
      .clu_idx_o       (clu_idx),
      .clu_et_o        (clu_et),
      .clu_qual_o      (clu_qual),
      .clu_quad_o      (clu_quad),
      .clu_raw_o       (clu_raw),
      .clu_dx_o        (clu_dx),
      .clu_dy_o        (clu_dy),
      .clu_bx_o        (clu_bx),
      .clu_epoch_o     (clu_epoch),
      .clu_degraded_o  (clu_degraded)
  );

  wire        mxf_valid;
  wire [ 1:0] mxf_pair;
  wire [19:0] mxf_et;
  wire [11:0] mxf_addr;
  wire [ 3:0] mxf_quad;
  wire [23:0] mxf_raw;
  wire [21:0] mxf_dx;
  wire [21:0] mxf_dy;
  wire [11:0] mxf_bx;
  wire [ 3:0] mxf_epoch;
  wire        mxf_degraded;

  epc_maxfind u_maxfind (
      .clk           (clk),
      .rst_n         (rst_maxfind_n),
      .clu_valid_i   (clu_valid),
      .clu_idx_i     (clu_idx),
      .clu_et_i      (clu_et),
      .clu_qual_i    (clu_qual),
      .clu_quad_i    (clu_quad),
      .clu_raw_i     (clu_raw),
      .clu_dx_i      (clu_dx),
      .clu_dy_i      (clu_dy),
      .clu_bx_i      (clu_bx),
      .clu_epoch_i   (clu_epoch),
      .clu_degraded_i(clu_degraded),
      .mxf_valid_o   (mxf_valid),
      .mxf_pair_o    (mxf_pair),
      .mxf_et_o      (mxf_et),
      .mxf_addr_o    (mxf_addr),
      .mxf_quad_o    (mxf_quad),
      .mxf_raw_o     (mxf_raw),
      .mxf_dx_o      (mxf_dx),
      .mxf_dy_o      (mxf_dy),
      .mxf_bx_o      (mxf_bx),
      .mxf_epoch_o   (mxf_epoch),
      .mxf_degraded_o(mxf_degraded)
  );

  // --------------------------------------------------------------------------
  // Position refinement
  // --------------------------------------------------------------------------
  wire       cog_valid;
  wire [2:0] cog_block;
  wire [7:0] cog_pos;

  epc_cog u_cog (
      .clk           (clk),
      .rst_n         (rst_cog_n),
      .mxf_valid_i   (mxf_valid),
      .mxf_pair_i    (mxf_pair),
      .mxf_raw_i     (mxf_raw),
      .mxf_dx_i      (mxf_dx),
      .mxf_dy_i      (mxf_dy),
      .mxf_epoch_i   (mxf_epoch),
      .cfg_cluster3_i(cfg_cluster3),
      .cog_valid_o   (cog_valid),
      .cog_block_o   (cog_block),
      .cog_pos_o     (cog_pos)
  );

  // --------------------------------------------------------------------------
  // Particle ID and crossing result
  // --------------------------------------------------------------------------
  wire         main_first_word = aln_main_valid & (aln_main_idx == 3'd0);
  wire         pid_valid;
  wire [255:0] pid_max_payload;
  wire [255:0] pid_unerased_payload;
  wire [ 11:0] pid_bx;
  wire [  3:0] pid_epoch;
  wire         pid_degraded;
  wire         pid_parity_err;
  wire         pid_parity_bank;
  wire [  7:0] pid_parity_addr;
  wire         pid_pair_valid;
  wire [  1:0] pid_pair;
  wire         pid_pair_bank;
  wire [ 19:0] pid_pair_et;
  wire [ 11:0] pid_pair_addr;
  wire [  3:0] pid_pair_flags;
  wire         pi0_valid;
  wire [  6:0] pi0_tag;

  epc_pid u_pid (
      .clk                   (clk),
      .rst_n                 (rst_pid_n),
      .main_first_i          (main_first_word),
      .main_bx_i             (aln_main_bx),
      .main_epoch_i          (aln_main_epoch),
      .main_degraded_i       (aln_main_degraded),
      .mxf_valid_i           (mxf_valid),
      .mxf_pair_i            (mxf_pair),
      .mxf_et_i              (mxf_et),
      .mxf_addr_i            (mxf_addr),
      .mxf_quad_i            (mxf_quad),
      .mxf_bx_i              (mxf_bx),
      .mxf_epoch_i           (mxf_epoch),
      .mxf_degraded_i        (mxf_degraded),
      .cog_valid_i           (cog_valid),
      .cog_block_i           (cog_block),
      .cog_pos_i             (cog_pos),
      .pi0_valid_i           (pi0_valid),
      .pi0_tag_i             (pi0_tag),
      .twr_ps_valid_i        (twr_ps_valid),
      .twr_ps_i              (twr_ps),
      .twr_bp_i              (twr_bp),
      .twr_ps_bx_i           (twr_ps_bx),
      .cfg_chip_mode_i       (cfg_chip_mode),
      .cfg_erase_i           (cfg_erase),
      .cfg_polarity_i        (cfg_polarity),
      .cfg_pid_lut_i         (cfg_pid_lut),
      .pid_valid_o           (pid_valid),
      .pid_max_payload_o     (pid_max_payload),
      .pid_unerased_payload_o(pid_unerased_payload),
      .pid_bx_o              (pid_bx),
      .pid_epoch_o           (pid_epoch),
      .pid_degraded_o        (pid_degraded),
      .pid_parity_err_o      (pid_parity_err),
      .pid_parity_bank_o     (pid_parity_bank),
      .pid_parity_addr_o     (pid_parity_addr),
      .pid_pair_valid_o      (pid_pair_valid),
      .pid_pair_o            (pid_pair),
      .pid_pair_bank_o       (pid_pair_bank),
      .pid_pair_et_o         (pid_pair_et),
      .pid_pair_addr_o       (pid_pair_addr),
      .pid_pair_flags_o      (pid_pair_flags)
  );

  // --------------------------------------------------------------------------
  // Neutral-pion tag
  // --------------------------------------------------------------------------
  epc_pi0 u_pi0 (
      .clk              (clk),
      .rst_n            (rst_pi0_n),
      .pid_pair_valid_i (pid_pair_valid),
      .pid_pair_i       (pid_pair),
      .pid_pair_bank_i  (pid_pair_bank),
      .pid_pair_et_i    (pid_pair_et),
      .pid_pair_addr_i  (pid_pair_addr),
      .pid_pair_flags_i (pid_pair_flags),
      .cfg_pi0_enable_i (cfg_pi0_enable),
      .cfg_pi0_min_et_i (cfg_pi0_min_et),
      .cfg_pi0_mass_lo_i(cfg_pi0_mass_lo),
      .cfg_pi0_mass_hi_i(cfg_pi0_mass_hi),
      .pi0_valid_o      (pi0_valid),
      .pi0_tag_o        (pi0_tag)
  );

  // --------------------------------------------------------------------------
  // Top-n selector
  // --------------------------------------------------------------------------
  wire         sel_valid;
  wire [255:0] sel_max_payload;
  wire [255:0] sel_cand_payload;
  wire [ 11:0] sel_bx;
  wire [  3:0] sel_epoch;
  wire         sel_degraded;

  epc_topn #(
      .NUM_SOURCES(EPC_NUM_SOURCES)
  ) u_topn (
      .clk               (clk),
      .rst_n             (rst_topn_n),
      .sel_in_valid_i    (aln_main_valid),
      .sel_in_idx_i      (aln_main_idx),
      .sel_in_data_i     (aln_main_data[EPC_LL_TOWER0*EPC_WORD_W+:EPC_NUM_SOURCES*EPC_WORD_W]),
      .sel_in_bx_i       (aln_main_bx),
      .sel_in_epoch_i    (aln_main_epoch),
      .sel_in_degraded_i (aln_main_degraded),
      .cfg_source_kind_i (cfg_source_kind),
      .cfg_sel_slot_i    (cfg_sel_slot),
      .sel_valid_o       (sel_valid),
      .sel_max_payload_o (sel_max_payload),
      .sel_cand_payload_o(sel_cand_payload),
      .sel_bx_o          (sel_bx),
      .sel_epoch_o       (sel_epoch),
      .sel_degraded_o    (sel_degraded)
  );

  // --------------------------------------------------------------------------
  // HCAL combiner
  // --------------------------------------------------------------------------
  wire         cfg_ext_req;
  wire         cfg_ext_write;
  wire [ 13:0] cfg_ext_addr;
  wire         cfg_ext_bank;
  wire [ 31:0] cfg_ext_wdata;
  wire [  3:0] cfg_ext_strb;
  wire         cfg_ext_wr_allow;
  wire         cfg_ext_parity_inject;
  wire         hcb_ext_req;
  wire         ext_ready;
  wire [ 31:0] ext_rdata;
  wire         ext_err;
  wire         hcb_ext_ready;
  wire [ 31:0] hcb_ext_rdata;
  wire [255:0] hcb_max_payload;
  wire         hcb_degraded;
  wire         hcb_parity_err;
  wire [  1:0] hcb_parity_slot;
  wire         hcb_parity_bank;
  wire [  6:0] hcb_parity_row;

  epc_hcal_comb u_hcal_comb (
      .clk(clk),
      .rst_n(rst_hcal_comb_n),
      .aln_main_valid_i(aln_main_valid),
      .aln_main_idx_i(aln_main_idx),
      .aln_main_data_i(aln_main_data[EPC_LL_ECALMAX0*EPC_WORD_W+:EPC_NUM_ECALMAX*EPC_WORD_W]),
      .aln_main_bx_i(aln_main_bx),
      .mxf_valid_i(mxf_valid),
      .mxf_pair_i(mxf_pair),
      .mxf_et_i(mxf_et),
      .mxf_addr_i(mxf_addr),
      .mxf_bx_i(mxf_bx),
      .mxf_bank_i(mxf_epoch[0]),
      .cfg_chip_mode_i(cfg_chip_mode),
      .cfg_route_i(cfg_route),
      .pid_valid_i(pid_valid),
      .pid_bx_i(pid_bx),
      .pid_max_payload_i(pid_max_payload),
      .pid_bank_i(pid_epoch[0]),
      .pid_degraded_i(pid_degraded),
      .hcb_max_payload_o(hcb_max_payload),
      .hcb_degraded_o(hcb_degraded),
      .hcb_parity_err_o(hcb_parity_err),
      .hcb_parity_slot_o(hcb_parity_slot),
      .hcb_parity_bank_o(hcb_parity_bank),
      .hcb_parity_row_o(hcb_parity_row),
      .cfg_ext_req_i(hcb_ext_req),
      .cfg_ext_write_i(cfg_ext_write),
      .cfg_ext_addr_i(cfg_ext_addr),
      .cfg_ext_bank_i(cfg_ext_bank),
      .cfg_ext_wdata_i(cfg_ext_wdata),
      .cfg_ext_strb_i(cfg_ext_strb),
      .cfg_ext_wr_allow_i(cfg_ext_wr_allow),
      .cfg_ext_parity_inject_i(cfg_ext_parity_inject),
      .hcb_ext_ready_o(hcb_ext_ready),
      .hcb_ext_rdata_o(hcb_ext_rdata)
  );

  // --------------------------------------------------------------------------
  // Output framer
  // --------------------------------------------------------------------------
  wire [3:0] frm_out_epoch;

  epc_out_framer u_out_framer (
      .clk                   (clk),
      .rst_n                 (rst_out_framer_n),
      .res_valid_i           (pid_valid),
      .res_max_payload_i     (hcb_max_payload),
      .res_unerased_payload_i(pid_unerased_payload),
      .res_bx_i              (pid_bx),
      .res_epoch_i           (pid_epoch),
      .res_degraded_i        (hcb_degraded),
      .sel_valid_i           (sel_valid),
      .sel_max_payload_i     (sel_max_payload),
      .sel_cand_payload_i    (sel_cand_payload),
      .sel_bx_i              (sel_bx),
      .sel_epoch_i           (sel_epoch),
      .sel_degraded_i        (sel_degraded),
      .hal_left_valid_i      (hal_left_valid),
      .hal_left_payload_i    (hal_left_payload),
      .hal_left_type_i       (hal_left_type),
      .hal_left_bx_i         (hal_left_bx),
      .hal_left_epoch_i      (hal_left_epoch),
      .hal_left_degraded_i   (hal_left_degraded),
      .hal_down_valid_i      (hal_down_valid),
      .hal_down_payload_i    (hal_down_payload),
      .hal_down_type_i       (hal_down_type),
      .hal_down_bx_i         (hal_down_bx),
      .hal_down_epoch_i      (hal_down_epoch),
      .hal_down_degraded_i   (hal_down_degraded),
      .cfg_chip_mode_i       (cfg_chip_mode),
      .cfg_out_lane_id_i     (cfg_out_lane_id),
      .bxt_restart_i         (bxt_restart),
      .out_data_o            (out_data),
      .out_valid_o           (out_valid),
      .frm_out_epoch_o       (frm_out_epoch)
  );

  // --------------------------------------------------------------------------
  // Configuration and commit
  // --------------------------------------------------------------------------
  epc_cfg u_cfg (
      .clk                    (clk),
      .rst_n                  (rst_cfg_n),
      .apb_psel_i             (apb_psel),
      .apb_penable_i          (apb_penable),
      .apb_pwrite_i           (apb_pwrite),
      .apb_paddr_i            (apb_paddr),
      .apb_pwdata_i           (apb_pwdata),
      .apb_pstrb_i            (apb_pstrb),
      .apb_pprot_i            (apb_pprot),
      .apb_prdata_o           (apb_prdata),
      .apb_pready_o           (apb_pready),
      .apb_pslverr_o          (apb_pslverr),
      .irq_o                  (irq),
      .cfg_orbit_copies_o     (cfg_orbit_copies),
      .cfg_bcr_offset_o       (cfg_bcr_offset),
      .cfg_h_left_o           (cfg_h_left),
      .cfg_h_down_o           (cfg_h_down),
      .cfg_align_o            (cfg_align),
      .cfg_release_phase_o    (cfg_release_phase),
      .cfg_lane_latency_o     (cfg_lane_latency),
      .cfg_setup_moved_o      (cfg_setup_moved),
      .cfg_force_hunt_o       (cfg_force_hunt),
      .cfg_cnt_clear_o        (cfg_cnt_clear),
      .cfg_failover_clear_o   (cfg_failover_clear),
      .cfg_chip_mode_o        (cfg_chip_mode),
      .cfg_cluster3_o         (cfg_cluster3),
      .cfg_erase_o            (cfg_erase),
      .cfg_polarity_o         (cfg_polarity),
      .cfg_failover_en_o      (cfg_failover_en),
      .cfg_fraction_o         (cfg_fraction),
      .cfg_lane_enable_o      (cfg_lane_enable),
      .cfg_spare_lane_o       (cfg_spare_lane),
      .cfg_spare_en_o         (cfg_spare_en),
      .cfg_out_lane_id_o      (cfg_out_lane_id),
      .cfg_source_kind_o      (cfg_source_kind),
      .cfg_sel_slot_o         (cfg_sel_slot),
      .cfg_pi0_enable_o       (cfg_pi0_enable),
      .cfg_pi0_min_et_o       (cfg_pi0_min_et),
      .cfg_pi0_mass_lo_o      (cfg_pi0_mass_lo),
      .cfg_pi0_mass_hi_o      (cfg_pi0_mass_hi),
      .cfg_remap_o            (cfg_remap),
      .cfg_route_o            (cfg_route),
      .cfg_join_right_o       (cfg_join_right),
      .cfg_join_up_o          (cfg_join_up),
      .cfg_pid_lut_o          (cfg_pid_lut),
      .bxt_offset_i           (bxt_cfg_offset),
      .bxt_left_bx_i          (bxt_cfg_left_bx),
      .bxt_left_seq_i         (bxt_cfg_left_seq),
      .bxt_down_seq_i         (bxt_cfg_down_seq),
      .bxt_main_seq_i         (bxt_cfg_main_seq),
      .bxt_bcr_error_i        (bxt_bcr_error),
      .bxt_synced_i           (bxt_synced),
      .cfg_left_epoch_o       (cfg_left_epoch),
      .cfg_down_epoch_o       (cfg_down_epoch),
      .cfg_main_epoch_o       (cfg_main_epoch),
      .frm_out_epoch_i        (frm_out_epoch),
      .rx_sync_state_i        (rx_sync_state),
      .rx_last_latency_i      (rx_last_latency),
      .rx_cnt_crc_i           (rx_cnt_crc),
      .rx_cnt_bx_i            (rx_cnt_bx),
      .rx_cnt_lock_i          (rx_cnt_lock),
      .rx_lock_loss_i         (rx_lock_loss),
      .aln_cnt_failover_i     (aln_cnt_failover),
      .pid_parity_err_i       (pid_parity_err),
      .pid_parity_bank_i      (pid_parity_bank),
      .pid_parity_addr_i      (pid_parity_addr),
      .hcb_parity_err_i       (hcb_parity_err),
      .hcb_parity_slot_i      (hcb_parity_slot),
      .hcb_parity_bank_i      (hcb_parity_bank),
      .hcb_parity_row_i       (hcb_parity_row),
      .cfg_ext_req_o          (cfg_ext_req),
      .cfg_ext_write_o        (cfg_ext_write),
      .cfg_ext_addr_o         (cfg_ext_addr),
      .cfg_ext_bank_o         (cfg_ext_bank),
      .cfg_ext_wdata_o        (cfg_ext_wdata),
      .cfg_ext_strb_o         (cfg_ext_strb),
      .cfg_ext_wr_allow_o     (cfg_ext_wr_allow),
      .cfg_ext_parity_inject_o(cfg_ext_parity_inject),
      .ext_ready_i            (ext_ready),
      .ext_rdata_i            (ext_rdata),
      .ext_err_i              (ext_err)
  );

  // --------------------------------------------------------------------------
  // Spy, inject and monitor
  // --------------------------------------------------------------------------
  // The spy and monitor registers lie below the lane region, the LUT window
  // above it.
  wire         ext_spy_sel = cfg_ext_addr < EPC_REG_LANE_BASE[15:2];
  wire         spy_ext_ready;
  wire [ 31:0] spy_ext_rdata;
  wire         spy_ext_err;
  wire [  7:0] mon_threshold;
  wire         mon_snapshot;
  wire         mon_clear;
  wire [255:0] mon_count;

  assign hcb_ext_req = cfg_ext_req & ~ext_spy_sel;
  assign ext_ready   = ext_spy_sel ? spy_ext_ready : hcb_ext_ready;
  assign ext_rdata   = ext_spy_sel ? spy_ext_rdata : hcb_ext_rdata;
  assign ext_err     = ext_spy_sel & spy_ext_err;

  epc_spy u_spy (
      .clk               (clk),
      .rst_n             (rst_spy_n),
      .phy_data_i        (phy_data),
      .out_data_i        (out_data),
      .bxt_bx_i          (bxt_bx),
      .bxt_phase_i       (bxt_phase),
      .cfg_orbit_len_i   (cfg_orbit_copies[EPC_ORBIT_SPY*12+:12]),
      .cfg_lane_latency_i(cfg_lane_latency),
      .spy_req_i         (cfg_ext_req & ext_spy_sel),
      .spy_write_i       (cfg_ext_write),
      .spy_addr_i        (cfg_ext_addr),
      .spy_wdata_i       (cfg_ext_wdata),
      .spy_strb_i        (cfg_ext_strb),
      .spy_ready_o       (spy_ext_ready),
      .spy_rdata_o       (spy_ext_rdata),
      .spy_err_o         (spy_ext_err),
      .mon_threshold_o   (mon_threshold),
      .mon_snapshot_o    (mon_snapshot),
      .mon_clear_o       (mon_clear),
      .mon_count_i       (mon_count),
      .spy_play_sel_o    (spy_play_sel),
      .spy_play_valid_o  (spy_play_valid),
      .spy_play_data_o   (spy_play_data)
  );

  epc_monitor u_monitor (
      .clk            (clk),
      .rst_n          (rst_monitor_n),
      .twr_valid_i    (twr_valid),
      .twr_idx_i      (twr_idx),
      .twr_rows_i     (twr_rows),
      .twr_epoch_i    (twr_epoch),
      .cfg_chip_mode_i(cfg_chip_mode),
      .bxt_restart_i  (bxt_restart),
      .mon_threshold_i(mon_threshold),
      .mon_snapshot_i (mon_snapshot),
      .mon_clear_i    (mon_clear),
      .mon_count_o    (mon_count)
  );

endmodule
