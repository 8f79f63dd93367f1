// ============================================================================
// epc_regfile_model.v : one-read one-write register-file macro model
// ============================================================================

module epc_regfile_model #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer             row;

  // Read data hold while ren_in is low. A read of the row being written
  // returns the old word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem_q[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

  // An unknown enable or address may write anywhere, so every row is lost.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem_q[row] <= {WIDTH{1'bx}};
      end
    end
  end

endmodule
