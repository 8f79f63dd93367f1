// ============================================================================
// epc_chain_link.sv : serializer link model with a set delay
// ============================================================================

module epc_chain_link #(
    parameter int DEPTH = 128
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [$clog2(DEPTH)-1:0] link_delay_i,
    input  logic [             31:0] link_data_i,
    input  logic                     link_valid_i,
    output logic [             31:0] link_data_o,
    output logic                     link_valid_o
);

  localparam int POINTER_WIDTH = $clog2(DEPTH);

  logic [             31:0] data_q     [DEPTH];
  logic [        DEPTH-1:0] valid_q;
  logic [POINTER_WIDTH-1:0] write_q;
  logic [POINTER_WIDTH-1:0] read_index;

  // ring of the last DEPTH words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        data_q[slot] <= '0;
      end
      valid_q <= '0;
      write_q <= '0;
    end else begin
      data_q[write_q]  <= link_data_i;
      valid_q[write_q] <= link_valid_i;
      write_q          <= write_q + 1'b1;
    end
  end

  // A delay of 0 reads the oldest word, so the testbench never sets it.
  assign read_index   = write_q - link_delay_i;
  assign link_data_o  = data_q[read_index];
  assign link_valid_o = valid_q[read_index];

endmodule
