// ============================================================================
// epc_align_xbar.v : logical-to-physical lane crossbar
// ============================================================================

module epc_align_xbar #(
    parameter integer IN_LANES  = 24,
    parameter integer OUT_LANES = 24,
    parameter integer WIDTH     = 32,
    parameter integer SELECT_W  = 5
) (
    input wire [IN_LANES*WIDTH-1:0] data_i,
    input wire [OUT_LANES*SELECT_W-1:0] select_i,
    output reg [OUT_LANES*WIDTH-1:0] data_o
);

  // One-hot AND-OR per output lane. A select past the last lane reads zero.
  integer out_lane;
  integer in_lane;

  always @(*) begin
    data_o = {OUT_LANES * WIDTH{1'b0}};
    for (out_lane = 0; out_lane < OUT_LANES; out_lane = out_lane + 1) begin
      for (in_lane = 0; in_lane < IN_LANES; in_lane = in_lane + 1) begin
        data_o[out_lane*WIDTH+:WIDTH] = data_o[out_lane*WIDTH+:WIDTH] |
            (data_i[in_lane*WIDTH+:WIDTH] &
             {WIDTH{select_i[out_lane*SELECT_W+:SELECT_W] == in_lane[SELECT_W-1:0]}});
      end
    end
  end

endmodule
