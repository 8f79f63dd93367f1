// ============================================================================
// epc_chain_link.sv : serializer link model with a fixed delay
// ============================================================================

module epc_chain_link #(
    parameter int DELAY = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] link_data_i,
    input  logic        link_valid_i,
    output logic [31:0] link_data_o,
    output logic        link_valid_o
);

  logic [31:0] data_q [DELAY];
  logic        valid_q[DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        data_q[stage]  <= '0;
        valid_q[stage] <= 1'b0;
      end
    end else begin
      data_q[0]  <= link_data_i;
      valid_q[0] <= link_valid_i;
      for (int stage = 1; stage < DELAY; stage++) begin
        data_q[stage]  <= data_q[stage-1];
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  assign link_data_o  = data_q[DELAY-1];
  assign link_valid_o = valid_q[DELAY-1];

endmodule
