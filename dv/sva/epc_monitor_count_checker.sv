// ============================================================================
// epc_monitor_count_checker.sv : monitor counts saturate, hold and add
// ============================================================================

module epc_monitor_count_checker #(
    parameter int COUNT_W = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 twr_valid_i,
    input logic [          2:0] twr_idx_i,
    input logic                 bxt_restart_i,
    input logic                 mon_snapshot_i,
    input logic                 mon_clear_i,
    input logic [8*COUNT_W-1:0] mon_count_o,
    input logic                 mon_add_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Snapshot and add history
  // --------------------------------------------------------------------------
  logic                 running;
  logic                 past_snapshot;
  logic                 past2_snapshot;
  logic                 past_cleared;
  logic                 past_still;
  logic [8*COUNT_W-1:0] past_count;
  logic                 add_due;
  logic                 cut;

  epc_ref_monitor #(
      .COUNT_W(COUNT_W)
  ) u_reference (
      .clk                 (clk),
      .rst_n               (rst_n),
      .twr_valid_i         (twr_valid_i),
      .twr_idx_i           (twr_idx_i),
      .bxt_restart_i       (bxt_restart_i),
      .mon_snapshot_i      (mon_snapshot_i),
      .mon_clear_i         (mon_clear_i),
      .mon_count_o         (mon_count_o),
      .ref_running_o       (running),
      .ref_past_snapshot_o (past_snapshot),
      .ref_past_cleared_o  (past_cleared),
      .ref_past_count_o    (past_count),
      .ref_add_due_o       (add_due),
      .ref_cut_o           (cut),
      .ref_past_still_o    (past_still),
      .ref_past2_snapshot_o(past2_snapshot)
  );

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // a crossing is added in its add cycle exactly when no restart cut it
  a_add_when_due :
  assert property (running |-> mon_add_q == add_due);

  for (genvar block = 0; block < 8; block++) begin : g_block
    wire [COUNT_W-1:0] count = mon_count_o[block*COUNT_W+:COUNT_W];
    wire [COUNT_W-1:0] past_block = past_count[block*COUNT_W+:COUNT_W];

    a_snapshot_hold :
    assert property (running && !past_snapshot |-> count == past_block);

    // without a clear the counts never fall, so they saturate instead of wrapping
    a_no_wrap :
    assert property (running && past_snapshot && !past_cleared |-> count >= past_block);

    // two snapshots in a row differ only by a clear or a crossing due
    a_no_add_undue :
    assert property (past_snapshot && past2_snapshot && past_still |-> count == past_block);
  end

  c_cut_crossing :
  cover property (cut);

endmodule

bind epc_monitor epc_monitor_count_checker #(
    .COUNT_W(COUNT_W)
) u_monitor_count_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .twr_valid_i   (twr_valid_i),
    .twr_idx_i     (twr_idx_i),
    .bxt_restart_i (bxt_restart_i),
    .mon_snapshot_i(mon_snapshot_i),
    .mon_clear_i   (mon_clear_i),
    .mon_count_o   (mon_count_o),
    .mon_add_q     (mon_add_q)
);
