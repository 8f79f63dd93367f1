// ============================================================================
// epc_topn_count.v : population count saturating at four
// ============================================================================

module epc_topn_count #(
    parameter integer WIDTH = 128
) (
    input  wire [WIDTH-1:0] bits_i,
    output wire [      3:0] count_o
);

  function automatic integer levels_for;
    input integer width;
    integer span;
    begin
      levels_for = 0;
      for (span = 1; span < width; span = span * 2) levels_for = levels_for + 1;
    end
  endfunction

  localparam integer LEVELS = levels_for(WIDTH);
  localparam integer PADDED = 1 << LEVELS;

  // --------------------------------------------------------------------------
  // Adder tree
  // --------------------------------------------------------------------------
  // Counts are thermometer coded, bit k set when the count is at least k + 1,
  // and kept as four planes, plane k holding bit k of every count. Each pass
  // adds the upper half of the counts to the lower half, one AND-OR level per
  // plane, and inputs past WIDTH count zero.
  reg [PADDED-1:0] plane0;
  reg [PADDED-1:0] plane1;
  reg [PADDED-1:0] plane2;
  reg [PADDED-1:0] plane3;
  reg [PADDED-1:0] upper0;
  reg [PADDED-1:0] upper1;
  reg [PADDED-1:0] upper2;
  reg [PADDED-1:0] upper3;

  integer level;

  always @* begin
    plane0 = {PADDED{1'b0}};
    plane0[WIDTH-1:0] = bits_i;
    plane1 = {PADDED{1'b0}};
    plane2 = {PADDED{1'b0}};
    plane3 = {PADDED{1'b0}};
    for (level = LEVELS - 1; level >= 0; level = level - 1) begin
      upper0 = plane0 >> (1 << level);
      upper1 = plane1 >> (1 << level);
      upper2 = plane2 >> (1 << level);
      upper3 = plane3 >> (1 << level);
      plane3 = plane3 | upper3 | (plane0 & upper2) | (plane1 & upper1) | (plane2 & upper0);
      plane2 = plane2 | upper2 | (plane0 & upper1) | (plane1 & upper0);
      plane1 = plane1 | upper1 | (plane0 & upper0);
      plane0 = plane0 | upper0;
    end
  end

  assign count_o = {plane3[0], plane2[0], plane1[0], plane0[0]};

endmodule
