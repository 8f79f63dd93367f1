// ============================================================================
// epc_topn_count_checker.sv : top-n counts against population counts
// ============================================================================

module epc_topn_count_checker #(
    parameter int WIDTH = 128
) (
    input logic             clk,
    input logic [WIDTH-1:0] bits,
    input logic [      3:0] count
);

  function automatic logic [3:0] thermometer(input int total);
    return {total >= 4, total >= 3, total >= 2, total >= 1};
  endfunction

  a_count :
  assert property (@(posedge clk) count == thermometer($countones(bits)));

endmodule

bind epc_topn_stage epc_topn_count_checker #(
    .WIDTH(WIDTH)
) u_topn_count_checker (
    .clk  (clk),
    .bits (reach),
    .count(reach_count)
);

bind epc_topn_slot epc_topn_count_checker #(
    .WIDTH(WIDTH)
) u_topn_above_count_checker (
    .clk  (clk),
    .bits (sel_above_s19),
    .count(sel_above_count_s19)
);
