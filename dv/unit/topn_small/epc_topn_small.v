// ============================================================================
// epc_topn_small.v : top-n selector at four sources
// ============================================================================

module epc_topn_small (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sel_in_valid_i,
    input  wire [  2:0] sel_in_idx_i,
    input  wire [127:0] sel_in_data_i,
    input  wire [ 11:0] sel_in_bx_i,
    input  wire [  3:0] sel_in_epoch_i,
    input  wire         sel_in_degraded_i,
    input  wire [  7:0] cfg_source_kind_i,
    input  wire [ 89:0] cfg_sel_slot_i,
    output wire         sel_valid_o,
    output wire [255:0] sel_max_payload_o,
    output wire [255:0] sel_cand_payload_o,
    output wire [ 11:0] sel_bx_o,
    output wire [  3:0] sel_epoch_o,
    output wire         sel_degraded_o
);

  epc_topn #(
      .NUM_SOURCES(4)
  ) u_topn (
      .clk               (clk),
      .rst_n             (rst_n),
      .sel_in_valid_i    (sel_in_valid_i),
      .sel_in_idx_i      (sel_in_idx_i),
      .sel_in_data_i     (sel_in_data_i),
      .sel_in_bx_i       (sel_in_bx_i),
      .sel_in_epoch_i    (sel_in_epoch_i),
      .sel_in_degraded_i (sel_in_degraded_i),
      .cfg_source_kind_i (cfg_source_kind_i),
      .cfg_sel_slot_i    (cfg_sel_slot_i),
      .sel_valid_o       (sel_valid_o),
      .sel_max_payload_o (sel_max_payload_o),
      .sel_cand_payload_o(sel_cand_payload_o),
      .sel_bx_o          (sel_bx_o),
      .sel_epoch_o       (sel_epoch_o),
      .sel_degraded_o    (sel_degraded_o)
  );

endmodule
