// ============================================================================
// epc_monitor_formal.sv : monitor counts saturate, hold and add
// ============================================================================

module epc_monitor_formal #(
    parameter integer COUNT_W = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         twr_valid_i,
    input logic [  2:0] twr_idx_i,
    input logic [815:0] twr_rows_i,
    input logic [  3:0] twr_epoch_i,
    input logic [  3:0] cfg_chip_mode_i,
    input logic         bxt_restart_i,
    input logic [  7:0] mon_threshold_i,
    input logic         mon_snapshot_i,
    input logic         mon_clear_i
);

  localparam integer BLOCKS = 8;
  localparam logic [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    assume (rst_n == !init_q);
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic [BLOCKS*COUNT_W-1:0] count;

  epc_monitor #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .twr_valid_i    (twr_valid_i),
      .twr_idx_i      (twr_idx_i),
      .twr_rows_i     (twr_rows_i),
      .twr_epoch_i    (twr_epoch_i),
      .cfg_chip_mode_i(cfg_chip_mode_i),
      .bxt_restart_i  (bxt_restart_i),
      .mon_threshold_i(mon_threshold_i),
      .mon_snapshot_i (mon_snapshot_i),
      .mon_clear_i    (mon_clear_i),
      .mon_count_o    (count)
  );

  // --------------------------------------------------------------------------
  // Snapshot history
  // --------------------------------------------------------------------------
  logic                      running;
  logic                      past_snapshot;
  logic                      past2_snapshot;
  logic                      past_cleared;
  logic                      past_still;
  logic [BLOCKS*COUNT_W-1:0] past_count;
  logic                      add_due;
  logic                      cut;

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
      .mon_count_o         (count),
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
  always_comb begin
    if (rst_n && running) begin
      for (int block = 0; block < BLOCKS; block++) begin
        if (!past_snapshot) begin
          assert (count[block*COUNT_W+:COUNT_W] == past_count[block*COUNT_W+:COUNT_W]);
        end else if (!past_cleared) begin
          assert (count[block*COUNT_W+:COUNT_W] >= past_count[block*COUNT_W+:COUNT_W]);
        end
      end
    end
  end

  // two snapshots in a row differ only by a clear or a crossing due
  always_comb begin
    if (rst_n && past_snapshot && past2_snapshot && past_still) begin
      assert (count == past_count);
    end
  end

  // saturation is reached
  always_comb begin
    if (rst_n) c_saturated : cover (count[COUNT_W-1:0] == COUNT_MAX);
  end

  // a restart cuts a crossing
  always_comb begin
    if (rst_n) c_cut : cover (cut);
  end

endmodule
