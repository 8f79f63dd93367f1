// ============================================================================
// epc_ref_monitor.sv : snapshot, clear and add history of the monitor
// ============================================================================

module epc_ref_monitor #(
    parameter int COUNT_W = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 twr_valid_i,
    input  logic [          2:0] twr_idx_i,
    input  logic                 bxt_restart_i,
    input  logic                 mon_snapshot_i,
    input  logic                 mon_clear_i,
    input  logic [8*COUNT_W-1:0] mon_count_o,
    output logic                 ref_running_o,
    output logic                 ref_past_snapshot_o,
    output logic                 ref_past_cleared_o,
    output logic [8*COUNT_W-1:0] ref_past_count_o,
    output logic                 ref_add_due_o,
    output logic                 ref_cut_o,
    output logic                 ref_past_still_o,
    output logic                 ref_past2_snapshot_o
);

  // --------------------------------------------------------------------------
  // Add cycles
  // --------------------------------------------------------------------------
  // The last row group reaches the monitor 3 cycles before its add cycle, and
  // the add cycle is 15 cycles after the main release check. A restart whose
  // first cycle is 1 to 9 cycles after the check cuts the crossing, so the
  // restarts of the 3rd to 11th cycle before the last group are looked up.
  localparam int ADD_LAG = 3;
  localparam int CUT_NEAR = 3;
  localparam int CUT_FAR = 11;

  logic [  CUT_FAR:1] restart_q;
  logic [ADD_LAG-1:0] last_q;
  logic               last_group;
  logic               cut;

  assign last_group = twr_valid_i && twr_idx_i == 3'd7;
  assign cut        = |restart_q[CUT_FAR:CUT_NEAR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
      last_q    <= '0;
    end else begin
      restart_q <= {restart_q[CUT_FAR-1:1], bxt_restart_i};
      last_q    <= {last_q[ADD_LAG-2:0], last_group && !cut};
    end
  end

  assign ref_add_due_o = last_q[ADD_LAG-1];
  assign ref_cut_o     = last_group && cut;

  // --------------------------------------------------------------------------
  // Snapshot history
  // --------------------------------------------------------------------------
  // A clear that meets a snapshot acts after it, so it counts as a clear since.
  // The history is kept in flops, because Verilator samples $past of a
  // per-block slice inside a generate loop wrongly.
  logic                 running_q;
  logic                 cleared_q;
  logic                 still_q;
  logic                 past_still_q;
  logic                 past_snapshot_q;
  logic                 past2_snapshot_q;
  logic                 past_cleared_q;
  logic [8*COUNT_W-1:0] past_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      cleared_q    <= 1'b0;
      still_q      <= 1'b0;
      past_still_q <= 1'b0;
    end else begin
      running_q    <= 1'b1;
      still_q      <= !mon_clear_i && !ref_add_due_o;
      past_still_q <= still_q;
      if (mon_clear_i) cleared_q <= 1'b1;
      else if (mon_snapshot_i) cleared_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    past_snapshot_q  <= mon_snapshot_i;
    past2_snapshot_q <= past_snapshot_q;
    past_cleared_q   <= cleared_q;
    past_count_q     <= mon_count_o;
  end

  assign ref_running_o        = running_q;
  assign ref_past_snapshot_o  = past_snapshot_q;
  assign ref_past2_snapshot_o = past2_snapshot_q;
  assign ref_past_cleared_o   = past_cleared_q;
  assign ref_past_count_o     = past_count_q;
  assign ref_past_still_o     = past_still_q;

endmodule
