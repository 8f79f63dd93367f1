// ============================================================================
// epc_sram_model.v : single-port SRAM macro simulation model
// ============================================================================

module epc_sram_model #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 34,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer             row;

  // Read data are unknown after any cycle without a clean read, as the RTL
  // model of the wrapper has them, so a user of held data fails here too.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

  // An unknown enable or address may write anywhere, so every row is lost.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        for (row = 0; row < DEPTH; row = row + 1) begin
          mem_q[row] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
