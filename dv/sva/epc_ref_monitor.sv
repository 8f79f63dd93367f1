// ============================================================================
// epc_ref_monitor.sv : snapshot and clear history of the monitor
// ============================================================================

module epc_ref_monitor #(
    parameter int COUNT_W = 32
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 mon_snapshot_i,
    input  logic                 mon_clear_i,
    input  logic [8*COUNT_W-1:0] mon_count_o,
    output logic                 ref_running_o,
    output logic                 ref_past_snapshot_o,
    output logic                 ref_past_cleared_o,
    output logic [8*COUNT_W-1:0] ref_past_count_o
);

  // A clear that meets a snapshot acts after it, so it counts as a clear since.
  // The history is kept in flops, because Verilator samples $past of a
  // per-block slice inside a generate loop wrongly.
  logic                 running_q;
  logic                 cleared_q;
  logic                 past_snapshot_q;
  logic                 past_cleared_q;
  logic [8*COUNT_W-1:0] past_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      cleared_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (mon_clear_i) cleared_q <= 1'b1;
      else if (mon_snapshot_i) cleared_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    past_snapshot_q <= mon_snapshot_i;
    past_cleared_q  <= cleared_q;
    past_count_q    <= mon_count_o;
  end

  assign ref_running_o       = running_q;
  assign ref_past_snapshot_o = past_snapshot_q;
  assign ref_past_cleared_o  = past_cleared_q;
  assign ref_past_count_o    = past_count_q;

endmodule
