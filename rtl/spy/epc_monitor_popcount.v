// ============================================================================
// epc_monitor_popcount.v : 32-bit population count tree
// ============================================================================

module epc_monitor_popcount (
    input  wire [31:0] hits_i,
    output wire [ 5:0] count_o
);

  genvar pair;

  // pair sums
  wire [31:0] level1;
  wire [23:0] level2;
  wire [15:0] level3;
  wire [ 9:0] level4;

  generate
    for (pair = 0; pair < 16; pair = pair + 1) begin : g_level1
      assign level1[pair*2+:2] = {1'b0, hits_i[2*pair]} + {1'b0, hits_i[2*pair+1]};
    end

    for (pair = 0; pair < 8; pair = pair + 1) begin : g_level2
      assign level2[pair*3+:3] = {1'b0, level1[4*pair+:2]} + {1'b0, level1[4*pair+2+:2]};
    end

    for (pair = 0; pair < 4; pair = pair + 1) begin : g_level3
      assign level3[pair*4+:4] = {1'b0, level2[6*pair+:3]} + {1'b0, level2[6*pair+3+:3]};
    end

    for (pair = 0; pair < 2; pair = pair + 1) begin : g_level4
      assign level4[pair*5+:5] = {1'b0, level3[8*pair+:4]} + {1'b0, level3[8*pair+4+:4]};
    end
  endgenerate

  assign count_o = {1'b0, level4[4:0]} + {1'b0, level4[9:5]};

endmodule
