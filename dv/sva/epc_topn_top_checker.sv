// ============================================================================
// epc_topn_top_checker.sv : selector and result strobe alignment
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

// The framer starts the maxima and candidate frames on the particle ID strobe
// in the cluster modes and on the selector strobe in selector mode.
module epc_topn_top_checker (
    input logic clk,
    input logic rst_n,
    input logic pid_valid,
    input logic sel_valid
);

  assert property (@(posedge clk) disable iff (!rst_n) sel_valid == pid_valid)
  else $error("topn: selector strobe and particle ID strobe differ");

endmodule

bind epc_top epc_topn_top_checker u_topn_top_checker (
    .clk      (clk),
    .rst_n    (rst_topn_n),
    .pid_valid(pid_valid),
    .sel_valid(sel_valid)
);

/* verilator lint_on SYNCASYNCNET */
