// ============================================================================
// epc_cluster_small.v : cluster former at eight columns
// ============================================================================

module epc_cluster_small #(
    parameter integer NUM_COLS = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        twr_valid_i,
    input  wire [                 2:0] twr_idx_i,
    input  wire [6*8*(NUM_COLS+1)-1:0] twr_rows_i,
    input  wire [      5*NUM_COLS-1:0] twr_join_right_i,
    input  wire [      5*NUM_COLS-1:0] twr_join_up_i,
    input  wire [                11:0] twr_bx_i,
    input  wire [                 3:0] twr_epoch_i,
    input  wire                        twr_degraded_i,
    input  wire [                 1:0] cfg_cluster3_i,
    input  wire [                11:0] cfg_fraction_i,
    output wire                        clu_valid_o,
    output wire [                 2:0] clu_idx_o,
    output wire [   4*10*NUM_COLS-1:0] clu_et_o,
    output wire [      4*NUM_COLS-1:0] clu_qual_o,
    output wire [    4*2*NUM_COLS-1:0] clu_quad_o,
    output wire [   4*12*NUM_COLS-1:0] clu_raw_o,
    output wire [   4*11*NUM_COLS-1:0] clu_dx_o,
    output wire [   4*11*NUM_COLS-1:0] clu_dy_o,
    output wire [                11:0] clu_bx_o,
    output wire [                 3:0] clu_epoch_o,
    output wire                        clu_degraded_o
);

  epc_cluster #(
      .NUM_COLS(NUM_COLS)
  ) u_cluster (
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
      .clu_raw_o       (clu_raw_o),
      .clu_dx_o        (clu_dx_o),
      .clu_dy_o        (clu_dy_o),
      .clu_bx_o        (clu_bx_o),
      .clu_epoch_o     (clu_epoch_o),
      .clu_degraded_o  (clu_degraded_o)
  );

endmodule
