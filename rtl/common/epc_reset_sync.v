// ============================================================================
// epc_reset_sync.v : reset release synchronizer with per-unit copies
// ============================================================================

module epc_reset_sync #(
    parameter integer COPIES = 1
) (
    input  wire              clk,
    input  wire              rst_n_i,
    output wire [COPIES-1:0] rst_n_o
);

  // --------------------------------------------------------------------------
  // First stage
  // --------------------------------------------------------------------------
  reg rst_meta_q;

  always @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Last stage, one copy per reader
  // --------------------------------------------------------------------------
  // Every copy samples the one first-stage flop, so all units leave reset on
  // the same edge. A full synchronizer per unit could resolve a late release
  // one cycle apart. The keep attribute stops synthesis from merging the
  // copies, and syn/synth.tcl moves it from these registers to their flops.
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg rst_sync_q;

      always @(posedge clk or negedge rst_n_i) begin
        if (!rst_n_i) begin
          rst_sync_q <= 1'b0;
        end else begin
          rst_sync_q <= rst_meta_q;
        end
      end

      assign rst_n_o[copy] = rst_sync_q;
    end
  endgenerate

endmodule
