// ============================================================================
// epc_topn_count_formal.sv : top-n count and prefix against population counts
// ============================================================================

module epc_topn_count_formal #(
    parameter integer WIDTH = 8
) (
    input logic [WIDTH-1:0] bits_i
);

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  logic [        3:0] count;
  logic [WIDTH*4-1:0] prefix;

  epc_topn_count #(
      .WIDTH(WIDTH)
  ) u_count (
      .bits_i (bits_i),
      .count_o(count)
  );

  epc_topn_prefix #(
      .WIDTH(WIDTH)
  ) u_prefix (
      .bits_i  (bits_i),
      .prefix_o(prefix)
  );

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------
  // Saturating counts in thermometer code, bit k set when at least k + 1 of
  // the bits counted are set.
  function automatic logic [3:0] thermometer(input logic [7:0] total);
    return {total >= 8'd4, total >= 8'd3, total >= 8'd2, total >= 8'd1};
  endfunction

  logic [7:0] running[WIDTH];

  always_comb begin
    running[0] = {7'd0, bits_i[0]};
    for (int index = 1; index < WIDTH; index++) begin
      running[index] = running[index-1] + {7'd0, bits_i[index]};
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    a_count : assert (count == thermometer(running[WIDTH-1]));
    for (int index = 0; index < WIDTH; index++) begin
      assert ({prefix[3*WIDTH+index], prefix[2*WIDTH+index], prefix[WIDTH+index], prefix[index]} ==
              thermometer(running[index]));
    end
  end

  // fourth set bit on the last input
  always_comb begin
    c_fourth_last : cover (count == 4'b1111 && !prefix[3*WIDTH+WIDTH-2] && bits_i[WIDTH-1]);
  end

endmodule
