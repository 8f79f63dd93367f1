// ============================================================================
// epc_topn_count.v : population count saturating at four
// ============================================================================

module epc_topn_count #(
    parameter integer WIDTH = 128
) (
    input  wire [WIDTH-1:0] bits_i,
    output wire [      3:0] count_o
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

  // --------------------------------------------------------------------------
  // Adder tree
  // --------------------------------------------------------------------------
  // Node n adds nodes 2n+1 and 2n+2. The leaves are nodes WIDTH-1 up, so any
  // width gives a full tree of 2*WIDTH-1 nodes.
  localparam integer NODES = 2 * WIDTH - 1;

  wire [NODES*4-1:0] node  /* verilator split_var */;

  genvar n;
  generate
    for (n = 0; n < WIDTH; n = n + 1) begin : g_leaf
      assign node[(WIDTH-1+n)*4+:4] = {3'b000, bits_i[n]};
    end

    for (n = 0; n < WIDTH - 1; n = n + 1) begin : g_node
      assign node[n*4+:4] = sat_add(node[(2*n+1)*4+:4], node[(2*n+2)*4+:4]);
    end
  endgenerate

  assign count_o = node[3:0];

endmodule
