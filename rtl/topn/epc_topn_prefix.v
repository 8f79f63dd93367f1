// ============================================================================
// epc_topn_prefix.v : prefix count saturating at four
// ============================================================================

module epc_topn_prefix #(
    parameter integer WIDTH = 128
) (
    input  wire [  WIDTH-1:0] bits_i,
    output wire [WIDTH*4-1:0] prefix_o
);

  // Counts up to four are thermometer coded, bit k set when the count is at
  // least k + 1, so a saturating add is one AND-OR level per bit.
  function automatic [3:0] sat_add;
    input [3:0] left;
    input [3:0] right;
    begin
      sat_add[0] = left[0] | right[0];
      sat_add[1] = left[1] | right[1] | (left[0] & right[0]);
      sat_add[2] = left[2] | right[2] | (left[0] & right[1]) | (left[1] & right[0]);
      sat_add[3] = left[3] | right[3] | (left[0] & right[2]) | (left[1] & right[1]) |
          (left[2] & right[0]);
    end
  endfunction

  function automatic integer levels_for;
    input integer width;
    integer span;
    begin
      levels_for = 0;
      for (span = 1; span < width; span = span * 2) levels_for = levels_for + 1;
    end
  endfunction

  localparam integer LEVELS = levels_for(WIDTH);

  // --------------------------------------------------------------------------
  // Sklansky prefix tree
  // --------------------------------------------------------------------------
  // At level l the upper half of every group of 2^(l+1) entries adds the last
  // entry of the lower half.
  reg [WIDTH*4-1:0] level;
  reg [WIDTH*4-1:0] next;

  integer i;
  integer l;

  always @* begin
    for (i = 0; i < WIDTH; i = i + 1) level[i*4+:4] = {3'b000, bits_i[i]};
    for (l = 0; l < LEVELS; l = l + 1) begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        if ((i >> l) % 2 == 1)
          next[i*4+:4] = sat_add(level[i*4+:4], level[(((i>>(l+1))<<(l+1))+(1<<l)-1)*4+:4]);
        else next[i*4+:4] = level[i*4+:4];
      end
      level = next;
    end
  end

  assign prefix_o = level;

endmodule
