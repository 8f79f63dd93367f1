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

  for (genvar block = 0; block < 8; block++) begin : g_block
    wire [COUNT_W-1:0] count = mon_count_o[block*COUNT_W+:COUNT_W];
    wire [COUNT_W-1:0] past_count = past_count_q[block*COUNT_W+:COUNT_W];

    a_snapshot_hold :
    assert property (running_q && !past_snapshot_q |-> count == past_count);

    // without a clear the counts never fall, so they saturate instead of wrapping
    a_no_wrap :
    assert property (running_q && past_snapshot_q && !past_cleared_q |-> count >= past_count);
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
