// ============================================================================
// epc_reset_sync_checker.sv : reset copies leave reset together
// ============================================================================

// The checker samples the asynchronous reset and its copies on the clock,
// which Verilator reports as a synchronous use of reset nets.
/* verilator lint_off SYNCASYNCNET */

module epc_reset_sync_checker #(
    parameter int COPIES = 1
) (
    input logic              clk,
    input logic              rst_n_i,
    input logic [COPIES-1:0] rst_n_o
);

  default clocking cb @(posedge clk);
  endclocking

  // edges that sampled rst_n_i high since it last fell, up to two
  logic [1:0] high_edges;

  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      high_edges <= 2'd0;
    end else if (high_edges != 2'd2) begin
      high_edges <= high_edges + 2'd1;
    end
  end

  a_copies_equal :
  assert property (rst_n_o == '0 || rst_n_o == '1);

  a_release_edge :
  assert property ((rst_n_o == '1) == (high_edges == 2'd2));

endmodule

bind epc_reset_sync epc_reset_sync_checker #(
    .COPIES(COPIES)
) u_reset_sync_checker (
    .clk    (clk),
    .rst_n_i(rst_n_i),
    .rst_n_o(rst_n_o)
);

/* verilator lint_on SYNCASYNCNET */
