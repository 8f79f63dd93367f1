// ============================================================================
// epc_cluster_unit.v : cluster former and maximum finder testbench top
// ============================================================================

module epc_cluster_unit (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         twr_valid_i,
    input  wire [  2:0] twr_idx_i,
    input  wire [815:0] twr_rows_i,
    input  wire [ 79:0] twr_join_right_i,
    input  wire [ 79:0] twr_join_up_i,
    input  wire [ 11:0] twr_bx_i,
    input  wire [  3:0] twr_epoch_i,
    input  wire         twr_degraded_i,
    input  wire [  1:0] cfg_cluster3_i,
    input  wire [ 11:0] cfg_fraction_i,
    output wire         clu_valid_o,
    output wire [  2:0] clu_idx_o,
    output wire [639:0] clu_et_o,
    output wire [ 63:0] clu_qual_o,
    output wire [127:0] clu_quad_o,
    output wire [ 11:0] clu_bx_o,
    output wire [  3:0] clu_epoch_o,
    output wire         clu_degraded_o,
    output wire         mxf_valid_o,
    output wire [  1:0] mxf_pair_o,
    output wire [ 19:0] mxf_et_o,
    output wire [ 11:0] mxf_addr_o,
    output wire [  3:0] mxf_quad_o,
    output wire [ 11:0] mxf_bx_o,
    output wire [  3:0] mxf_epoch_o,
    output wire         mxf_degraded_o
);

  epc_cluster u_cluster (
      .clk             (clk),
      .rst_n           (rst_n),
      .twr_valid_i     (twr_valid_i),
      .twr_idx_i       (twr_idx_i),
      .twr_rows_i      (twr_rows_i),
      .twr_join_right_i(twr_join_right_i),
      .twr_join_up_i   (twr_join_up_i),
      .twr_bx_i        (twr_bx_i),
      .twr_epoch_i     (twr_epoch_i),
      .twr_degraded_i  (twr_degraded_i),
      .cfg_cluster3_i  (cfg_cluster3_i),
      .cfg_fraction_i  (cfg_fraction_i),
      .clu_valid_o     (clu_valid_o),
      .clu_idx_o       (clu_idx_o),
      .clu_et_o        (clu_et_o),
      .clu_qual_o      (clu_qual_o),
      .clu_quad_o      (clu_quad_o),
      .clu_bx_o        (clu_bx_o),
      .clu_epoch_o     (clu_epoch_o),
      .clu_degraded_o  (clu_degraded_o)
  );

  epc_maxfind u_maxfind (
      .clk           (clk),
      .rst_n         (rst_n),
      .clu_valid_i   (clu_valid_o),
      .clu_idx_i     (clu_idx_o),
      .clu_et_i      (clu_et_o),
      .clu_qual_i    (clu_qual_o),
      .clu_quad_i    (clu_quad_o),
      .clu_bx_i      (clu_bx_o),
      .clu_epoch_i   (clu_epoch_o),
      .clu_degraded_i(clu_degraded_o),
      .mxf_valid_o   (mxf_valid_o),
      .mxf_pair_o    (mxf_pair_o),
      .mxf_et_o      (mxf_et_o),
      .mxf_addr_o    (mxf_addr_o),
      .mxf_quad_o    (mxf_quad_o),
      .mxf_bx_o      (mxf_bx_o),
      .mxf_epoch_o   (mxf_epoch_o),
      .mxf_degraded_o(mxf_degraded_o)
  );

endmodule
