// ============================================================================
// epc_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module epc_ram_1r1w #(
    parameter integer DEPTH  = 128,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input  wire              clk,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] waddr_i,
    input  wire [ WIDTH-1:0] wdata_i,
    input  wire              re_i,
    input  wire [ADDR_W-1:0] raddr_i,
    output wire [ WIDTH-1:0] rdata_o
);

`ifdef EPC_ASAP7
  localparam integer TARGET_ASAP7 = 1;
`else
  localparam integer TARGET_ASAP7 = 0;
`endif

  localparam SHAPE_128X64 = (TARGET_ASAP7 == 1) && (DEPTH == 128) && (WIDTH == 64);
  localparam SHAPE_32X46 = (TARGET_ASAP7 == 1) && (DEPTH == 32) && (WIDTH == 46);

  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  generate
    if (!SHAPE_128X64 && !SHAPE_32X46) begin : g_model
      reg [WIDTH-1:0] mem_q   [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we_i) begin
          mem_q[waddr_i] <= wdata_i;
        end
      end

      // a read of the row being written returns the old word
      always @(posedge clk) begin
        if (re_i) begin
          rdata_q <= mem_q[raddr_i];
        end
      end

      assign rdata_o = rdata_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // ASAP7 register-file macros
  // --------------------------------------------------------------------------
`ifdef EPC_ASAP7
  // The macro output is assumed to hold while ren_in is low, as the model does.
  generate
    if (SHAPE_128X64) begin : g_regfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
    if (SHAPE_32X46) begin : g_regfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
  endgenerate
`endif

endmodule
