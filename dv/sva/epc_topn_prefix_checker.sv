// ============================================================================
// epc_topn_prefix_checker.sv : top-n prefix counts against running counts
// ============================================================================

module epc_topn_prefix_checker #(
    parameter int WIDTH = 128
) (
    input logic               clk,
    input logic [  WIDTH-1:0] bits,
    input logic [WIDTH*4-1:0] prefix
);

  function automatic logic [3:0] thermometer(input int total);
    return {total >= 4, total >= 3, total >= 2, total >= 1};
  endfunction

  // entry i counts bits 0 to i
  logic prefix_ok;

  always_comb begin
    int total;
    logic [3:0] entry;
    total     = 0;
    prefix_ok = 1'b1;
    for (int index = 0; index < WIDTH; index++) begin
      total = total + int'(bits[index]);
      entry = {prefix[3*WIDTH+index], prefix[2*WIDTH+index], prefix[WIDTH+index], prefix[index]};
      if (entry != thermometer(total)) prefix_ok = 1'b0;
    end
  end

  a_prefix :
  assert property (@(posedge clk) prefix_ok);

endmodule

bind epc_topn_slot epc_topn_prefix_checker #(
    .WIDTH(WIDTH)
) u_topn_tie_prefix_checker (
    .clk   (clk),
    .bits  (sel_tied_s19),
    .prefix(sel_tie_prefix_s19)
);
