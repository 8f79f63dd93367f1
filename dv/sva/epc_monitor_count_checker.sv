// ============================================================================
// epc_monitor_count_checker.sv : monitor counts saturate and hold
// ============================================================================

module epc_monitor_count_checker #(
    parameter int COUNT_W = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 mon_snapshot_i,
    input logic                 mon_clear_i,
    input logic [8*COUNT_W-1:0] mon_count_o
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Snapshot history
  // --------------------------------------------------------------------------
  logic                 running;
  logic                 past_snapshot;
  logic                 past_cleared;
  logic [8*COUNT_W-1:0] past_count;

  epc_ref_monitor #(
      .COUNT_W(COUNT_W)
  ) u_reference (
      .clk                (clk),
      .rst_n              (rst_n),
      .mon_snapshot_i     (mon_snapshot_i),
      .mon_clear_i        (mon_clear_i),
      .mon_count_o        (mon_count_o),
      .ref_running_o      (running),
      .ref_past_snapshot_o(past_snapshot),
      .ref_past_cleared_o (past_cleared),
      .ref_past_count_o   (past_count)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  for (genvar block = 0; block < 8; block++) begin : g_block
    wire [COUNT_W-1:0] count = mon_count_o[block*COUNT_W+:COUNT_W];
    wire [COUNT_W-1:0] past_block = past_count[block*COUNT_W+:COUNT_W];

    a_snapshot_hold :
    assert property (running && !past_snapshot |-> count == past_block);

    // without a clear the counts never fall, so they saturate instead of wrapping
    a_no_wrap :
    assert property (running && past_snapshot && !past_cleared |-> count >= past_block);
  end

endmodule

bind epc_monitor epc_monitor_count_checker #(
    .COUNT_W(COUNT_W)
) u_monitor_count_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mon_snapshot_i(mon_snapshot_i),
    .mon_clear_i   (mon_clear_i),
    .mon_count_o   (mon_count_o)
);
