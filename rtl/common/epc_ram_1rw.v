// ============================================================================
// epc_ram_1rw.v : single-port RAM wrapper
// ============================================================================

module epc_ram_1rw #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 34,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_i,
    input  wire              we_i,
    input  wire [ADDR_W-1:0] addr_i,
    input  wire [ WIDTH-1:0] wdata_i,
    output wire [ WIDTH-1:0] rdata_o
);

`ifdef EPC_ASAP7
  localparam integer TARGET_ASAP7 = 1;
`else
  localparam integer TARGET_ASAP7 = 0;
`endif

  localparam SHAPE_256X34 = (TARGET_ASAP7 == 1) && (DEPTH == 256) && (WIDTH == 34);
  localparam SHAPE_256X256 = (TARGET_ASAP7 == 1) && (DEPTH == 256) && (WIDTH == 256);
  localparam SHAPE_256X128 = (TARGET_ASAP7 == 1) && (DEPTH == 256) && (WIDTH == 128);
  localparam SHAPE_MACRO = SHAPE_256X34 || SHAPE_256X256 || SHAPE_256X128;

  // --------------------------------------------------------------------------
  // Behavioural model
  // --------------------------------------------------------------------------
  // The macro drives unknown read data after a cycle without a read, so the
  // model does the same and a user that relies on held data fails in test.
  generate
    if (!SHAPE_MACRO) begin : g_model
      reg [WIDTH-1:0] mem_q   [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce_i && we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
      end

      always @(posedge clk) begin
        if (ce_i && !we_i) begin
          rdata_q <= mem_q[addr_i];
        end else begin
          rdata_q <= {WIDTH{1'bx}};
        end
      end

      assign rdata_o = rdata_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // ASAP7 SRAM macro
  // --------------------------------------------------------------------------
`ifdef EPC_ASAP7
  generate
    if (SHAPE_256X34) begin : g_sram_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end

    if (SHAPE_256X256) begin : g_sram_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end

    if (SHAPE_256X128) begin : g_sram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endgenerate
`endif

endmodule
