// ============================================================================
// epc_halo_tx.v : left and down halo payloads
// ============================================================================

module epc_halo_tx (
    input  wire         clk,
    input  wire         rst_n,
    // left-halo stream
    input  wire         aln_left_valid_i,
    input  wire [  2:0] aln_left_idx_i,
    input  wire [ 31:0] aln_left_data_i,
    input  wire [ 11:0] aln_left_bx_i,
    input  wire [  3:0] aln_left_epoch_i,
    input  wire         aln_left_degraded_i,
    // down-halo word
    input  wire         aln_down_valid_i,
    // Only byte 0 of each lane's first word is relayed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [543:0] aln_down_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 11:0] aln_down_bx_i,
    input  wire [  3:0] aln_down_epoch_i,
    input  wire         aln_down_degraded_i,
    // configuration
    input  wire [  3:0] cfg_chip_mode_i,
    // left payload
    output wire         hal_left_valid_o,
    output wire [255:0] hal_left_payload_o,
    output wire [  2:0] hal_left_type_o,
    output wire [ 11:0] hal_left_bx_o,
    output wire [  3:0] hal_left_epoch_o,
    output wire         hal_left_degraded_o,
    // down payload
    output wire         hal_down_valid_o,
    output wire [255:0] hal_down_payload_o,
    output wire [  2:0] hal_down_type_o,
    output wire [ 11:0] hal_down_bx_o,
    output wire [  3:0] hal_down_epoch_o,
    output wire         hal_down_degraded_o
);

  `include "epc_defs.vh"

  localparam integer MODE_W = 2;
  localparam integer PAYLOAD_W = EPC_PAYLOAD_WORDS * EPC_WORD_W;
  localparam integer STAGE_WORDS = EPC_PAYLOAD_WORDS - 1;
  localparam integer ROW_W = EPC_COLS * EPC_ET_W;
  localparam integer CORNER_LSB = EPC_COLS * EPC_WORD_W;
  localparam integer DOWN_PAD_W = PAYLOAD_W - ROW_W - EPC_ET_W;

  localparam [EPC_WORD_IDX_W-1:0] IDX_LAST = {EPC_WORD_IDX_W{1'b1}};

  function automatic is_selector;
    input [2*MODE_W-1:0] modes;
    input bank;
    begin
      is_selector = ((bank ? modes[MODE_W+:MODE_W] : modes[0+:MODE_W]) == EPC_MODE_SEL);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Left lane
  // --------------------------------------------------------------------------
  // Words 1 to 7 wait in a stage so that the payload only changes with the
  // strobe after word 8.
  reg [STAGE_WORDS*EPC_WORD_W-1:0] hal_left_stage_q;
  reg [PAYLOAD_W-1:0] hal_left_payload_q;
  reg hal_left_valid_q;
  reg [EPC_HDR_TYPE_W-1:0] hal_left_type_q;
  reg [EPC_BX_W-1:0] hal_left_bx_q;
  reg [EPC_EPOCH_W-1:0] hal_left_epoch_q;
  reg hal_left_degraded_q;

  wire hal_left_last = aln_left_valid_i & (aln_left_idx_i == IDX_LAST);
  wire hal_left_selector = is_selector(cfg_chip_mode_i, aln_left_epoch_i[0]);

  genvar word;
  generate
    for (word = 0; word < STAGE_WORDS; word = word + 1) begin : g_left_stage
      localparam [EPC_WORD_IDX_W-1:0] WORD_IDX = word;
      always @(posedge clk) begin
        if (aln_left_valid_i && aln_left_idx_i == WORD_IDX) begin
          hal_left_stage_q[word*EPC_WORD_W+:EPC_WORD_W] <= aln_left_data_i;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (hal_left_last) begin
      hal_left_payload_q <= hal_left_selector ? {PAYLOAD_W{1'b0}} :
                                                {aln_left_data_i, hal_left_stage_q};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hal_left_valid_q    <= 1'b0;
      hal_left_type_q     <= EPC_FT_IDLE;
      hal_left_bx_q       <= {EPC_BX_W{1'b0}};
      hal_left_epoch_q    <= {EPC_EPOCH_W{1'b0}};
      hal_left_degraded_q <= 1'b0;
    end else begin
      hal_left_valid_q <= hal_left_last;
      if (hal_left_last) begin
        hal_left_type_q     <= hal_left_selector ? EPC_FT_IDLE : EPC_FT_HALO_COL;
        hal_left_bx_q       <= aln_left_bx_i;
        hal_left_epoch_q    <= aln_left_epoch_i;
        hal_left_degraded_q <= ~hal_left_selector & aln_left_degraded_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Down lane
  // --------------------------------------------------------------------------
  // Byte 0 of every tower column and of the right halo is staged at offset 10
  // and presented with the strobe at offset 12.
  reg [ROW_W-1:0] hal_down_row_q;
  reg [EPC_ET_W-1:0] hal_down_corner_q;
  reg hal_down_stage_valid_q;
  reg [EPC_BX_W-1:0] hal_down_stage_bx_q;
  reg [EPC_EPOCH_W-1:0] hal_down_stage_epoch_q;
  reg hal_down_stage_degraded_q;
  reg [PAYLOAD_W-1:0] hal_down_payload_q;
  reg hal_down_valid_q;
  reg [EPC_HDR_TYPE_W-1:0] hal_down_type_q;
  reg [EPC_BX_W-1:0] hal_down_bx_q;
  reg [EPC_EPOCH_W-1:0] hal_down_epoch_q;
  reg hal_down_degraded_q;
  wire [ROW_W-1:0] hal_down_row;

  wire hal_down_selector = is_selector(cfg_chip_mode_i, hal_down_stage_epoch_q[0]);
  wire [PAYLOAD_W-1:0] hal_down_payload = {{DOWN_PAD_W{1'b0}}, hal_down_corner_q, hal_down_row_q};

  generate
    for (word = 0; word < EPC_COLS; word = word + 1) begin : g_down_col
      assign hal_down_row[word*EPC_ET_W+:EPC_ET_W] = aln_down_data_i[word*EPC_WORD_W+:EPC_ET_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (aln_down_valid_i) begin
      hal_down_row_q    <= hal_down_row;
      hal_down_corner_q <= aln_down_data_i[CORNER_LSB+:EPC_ET_W];
    end
    if (hal_down_stage_valid_q) begin
      hal_down_payload_q <= hal_down_selector ? {PAYLOAD_W{1'b0}} : hal_down_payload;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hal_down_stage_valid_q    <= 1'b0;
      hal_down_stage_bx_q       <= {EPC_BX_W{1'b0}};
      hal_down_stage_epoch_q    <= {EPC_EPOCH_W{1'b0}};
      hal_down_stage_degraded_q <= 1'b0;
      hal_down_valid_q          <= 1'b0;
      hal_down_type_q           <= EPC_FT_IDLE;
      hal_down_bx_q             <= {EPC_BX_W{1'b0}};
      hal_down_epoch_q          <= {EPC_EPOCH_W{1'b0}};
      hal_down_degraded_q       <= 1'b0;
    end else begin
      hal_down_stage_valid_q <= aln_down_valid_i;
      if (aln_down_valid_i) begin
        hal_down_stage_bx_q       <= aln_down_bx_i;
        hal_down_stage_epoch_q    <= aln_down_epoch_i;
        hal_down_stage_degraded_q <= aln_down_degraded_i;
      end

      hal_down_valid_q <= hal_down_stage_valid_q;
      if (hal_down_stage_valid_q) begin
        hal_down_type_q     <= hal_down_selector ? EPC_FT_IDLE : EPC_FT_HALO_ROW;
        hal_down_bx_q       <= hal_down_stage_bx_q;
        hal_down_epoch_q    <= hal_down_stage_epoch_q;
        hal_down_degraded_q <= ~hal_down_selector & hal_down_stage_degraded_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign hal_left_valid_o    = hal_left_valid_q;
  assign hal_left_payload_o  = hal_left_payload_q;
  assign hal_left_type_o     = hal_left_type_q;
  assign hal_left_bx_o       = hal_left_bx_q;
  assign hal_left_epoch_o    = hal_left_epoch_q;
  assign hal_left_degraded_o = hal_left_degraded_q;

  assign hal_down_valid_o    = hal_down_valid_q;
  assign hal_down_payload_o  = hal_down_payload_q;
  assign hal_down_type_o     = hal_down_type_q;
  assign hal_down_bx_o       = hal_down_bx_q;
  assign hal_down_epoch_o    = hal_down_epoch_q;
  assign hal_down_degraded_o = hal_down_degraded_q;

endmodule
