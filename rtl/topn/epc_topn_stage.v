// ============================================================================
// epc_topn_stage.v : one threshold bit of the top-n search
// ============================================================================

module epc_topn_stage #(
    parameter integer WIDTH = 128
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] above_i,
    input  wire [WIDTH-1:0] tied_i,
    input  wire [WIDTH-1:0] et_bit_i,
    input  wire [      2:0] count_i,
    output reg  [WIDTH-1:0] above_o,
    output reg  [WIDTH-1:0] tied_o
);

  // --------------------------------------------------------------------------
  // Inputs at or above the trial value
  // --------------------------------------------------------------------------
  // above: ET bits above this one exceed the threshold so far
  // tied:  ET bits above this one equal the threshold so far
  wire [WIDTH-1:0] reach = above_i | (tied_i & et_bit_i);
  wire [      3:0] reach_count;

  epc_topn_count #(
      .WIDTH(WIDTH)
  ) u_count (
      .bits_i (reach),
      .count_o(reach_count)
  );

  reg keep;

  always @* begin
    case (count_i)
      3'd0:    keep = 1'b1;
      3'd1:    keep = reach_count[0];
      3'd2:    keep = reach_count[1];
      3'd3:    keep = reach_count[2];
      default: keep = reach_count[3];
    endcase
  end

  // --------------------------------------------------------------------------
  // Fix the bit
  // --------------------------------------------------------------------------
  // The threshold itself is never stored. Once every bit is fixed, above
  // marks the inputs over the threshold and tied those equal to it.
  always @(posedge clk) begin
    if (keep) begin
      above_o <= above_i;
      tied_o  <= tied_i & et_bit_i;
    end else begin
      above_o <= reach;
      tied_o  <= tied_i & ~et_bit_i;
    end
  end

endmodule
