// ============================================================================
// epc_reset_sync.v : reset release synchronizer
// ============================================================================

module epc_reset_sync (
    input  wire clk,
    input  wire rst_n_i,
    output wire rst_n_o
);

  reg rst_meta_q;
  reg rst_sync_q;

  // assert at once, release after two edges
  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n_o = rst_sync_q;

endmodule
