// ============================================================================
// epc_rx_counter.v : saturating error counter with clear
// ============================================================================

module epc_rx_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear_i,
    input  wire        incr_i,
    output reg  [15:0] count_o
);

  `include "epc_defs.vh"

  localparam [EPC_CNT_W-1:0] COUNT_MAX = {EPC_CNT_W{1'b1}};

  // clear wins over a count in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= {EPC_CNT_W{1'b0}};
    end else if (clear_i) begin
      count_o <= {EPC_CNT_W{1'b0}};
    end else if (incr_i && count_o != COUNT_MAX) begin
      count_o <= count_o + 1'b1;
    end
  end

endmodule
