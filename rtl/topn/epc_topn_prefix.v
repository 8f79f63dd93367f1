// ============================================================================
// epc_topn_prefix.v : prefix count saturating at four
// ============================================================================

module epc_topn_prefix #(
    parameter integer WIDTH = 128
) (
    input  wire [  WIDTH-1:0] bits_i,
    output reg  [WIDTH*4-1:0] prefix_o
);

  // --------------------------------------------------------------------------
  // Kogge-Stone prefix tree
  // --------------------------------------------------------------------------
  // Entry i of the result counts bits 0 to i. Counts are thermometer coded as
  // in epc_topn_count, plane k at [k*WIDTH +: WIDTH]. At span d every entry
  // adds the entry d below it, so the fan-out stays at two.
  reg [WIDTH-1:0] plane0;
  reg [WIDTH-1:0] plane1;
  reg [WIDTH-1:0] plane2;
  reg [WIDTH-1:0] plane3;
  reg [WIDTH-1:0] lower0;
  reg [WIDTH-1:0] lower1;
  reg [WIDTH-1:0] lower2;
  reg [WIDTH-1:0] lower3;

  integer span;

  always @* begin
    plane0 = bits_i;
    plane1 = {WIDTH{1'b0}};
    plane2 = {WIDTH{1'b0}};
    plane3 = {WIDTH{1'b0}};
    for (span = 1; span < WIDTH; span = span * 2) begin
      lower0 = plane0 << span;
      lower1 = plane1 << span;
      lower2 = plane2 << span;
      lower3 = plane3 << span;
      plane3 = plane3 | lower3 | (plane0 & lower2) | (plane1 & lower1) | (plane2 & lower0);
      plane2 = plane2 | lower2 | (plane0 & lower1) | (plane1 & lower0);
      plane1 = plane1 | lower1 | (plane0 & lower0);
      plane0 = plane0 | lower0;
    end
    prefix_o = {plane3, plane2, plane1, plane0};
  end

endmodule
