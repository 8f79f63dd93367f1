// ============================================================================
// epc_tower.v : tower rows, adjacency masks and preshower image
// ============================================================================

module epc_tower (
    input  wire          clk,
    input  wire          rst_n,
    // main release stream
    input  wire          aln_main_valid_i,
    input  wire [   2:0] aln_main_idx_i,
    // logical lane 23 is not used in any mode
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 767:0] aln_main_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  11:0] aln_main_bx_i,
    input  wire [   3:0] aln_main_epoch_i,
    input  wire          aln_main_degraded_i,
    // adjacency masks, both banks
    input  wire [1023:0] cfg_join_right_i,
    input  wire [1023:0] cfg_join_up_i,
    // row groups
    output reg           twr_valid_o,
    output reg  [   2:0] twr_idx_o,
    output reg  [ 815:0] twr_rows_o,
    output reg  [  79:0] twr_join_right_o,
    output reg  [  79:0] twr_join_up_o,
    output reg  [  11:0] twr_bx_o,
    output reg  [   3:0] twr_epoch_o,
    output reg           twr_degraded_o,
    // preshower image
    output reg           twr_ps_valid_o,
    output reg  [ 626:0] twr_ps_o,
    output reg  [ 626:0] twr_bp_o,
    output reg  [  11:0] twr_ps_bx_o
);

  `include "epc_defs.vh"

  // verilog_format: off
  localparam integer              COL_W       = EPC_ROWS_PER_WORD * EPC_ET_W;
  localparam integer              ROW_W       = EPC_HALO_COLS * EPC_ET_W;
  localparam integer              WORD_W      = EPC_HALO_COLS * COL_W;
  localparam integer              ROW_SLOTS   = 6;
  localparam integer              MASK_SLOTS  = 5;
  localparam integer              MASK_ROW_W  = EPC_COLS;
  localparam integer              MASK_WIN_W  = MASK_SLOTS * MASK_ROW_W;
  localparam integer              BANK_MASK_W = EPC_COLS * EPC_ROWS;
  localparam integer              PAD_MASK_W  = BANK_MASK_W + MASK_ROW_W;
  localparam integer              PAD_IDX_W   = 10;
  localparam integer              GROUP_SHIFT = 6;
  localparam integer              TOP_BYTE    = EPC_ROWS_PER_WORD - 1;
  localparam integer              CORNER_IDX  = 4;
  localparam integer              PS_LANE_W   = EPC_PAYLOAD_WORDS * EPC_WORD_W;
  localparam integer              PS_STAGE_W  = (EPC_PAYLOAD_WORDS - 1) * EPC_WORD_W;
  localparam integer              PS_VEC_W    = EPC_NUM_PSBP * PS_LANE_W;
  localparam [EPC_WORD_IDX_W-1:0] FIRST_IDX   = {EPC_WORD_IDX_W{1'b0}};
  localparam [EPC_WORD_IDX_W-1:0] LAST_IDX    = {EPC_WORD_IDX_W{1'b1}};
  // verilog_format: on

  genvar col;
  genvar byte_idx;
  genvar lane;
  genvar word;
  genvar ps_cell;

  // --------------------------------------------------------------------------
  // Column words of the incoming payload word
  // --------------------------------------------------------------------------
  // Column 16 is the right halo on logical lane 17.
  wire [WORD_W-1:0] twr_word_in;

  generate
    for (col = 0; col < EPC_HALO_COLS; col = col + 1) begin : g_word_in
      localparam integer LANE = (col < EPC_COLS) ? EPC_LL_TOWER0 + col : EPC_LL_HALO_COL;
      assign twr_word_in[col*COL_W+:COL_W] = aln_main_data_i[LANE*EPC_WORD_W+:EPC_WORD_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Row storage
  // --------------------------------------------------------------------------
  // A group is emitted with the word that brings its upper neighbour row, so
  // the last group comes one cycle after the stream, with the halo row on top.
  reg  [WORD_W-1:0] twr_word_q;
  reg  [ ROW_W-1:0] twr_below_q;
  reg  [ ROW_W-1:0] twr_halo_row_q;
  reg               twr_last_q;
  reg  [      11:0] twr_bx_q;
  reg  [       3:0] twr_epoch_q;
  reg               twr_degraded_q;

  wire              twr_first_word = aln_main_valid_i & (aln_main_idx_i == FIRST_IDX);
  wire              twr_shift = aln_main_valid_i & (aln_main_idx_i != FIRST_IDX);
  wire              twr_emit = twr_shift | twr_last_q;
  wire [       2:0] twr_group = twr_last_q ? LAST_IDX : aln_main_idx_i - 3'd1;

  wire [ ROW_W-1:0] twr_word_top;
  wire [ ROW_W-1:0] twr_in_bottom;

  generate
    for (col = 0; col < EPC_HALO_COLS; col = col + 1) begin : g_edge_rows
      assign twr_word_top[col*EPC_ET_W+:EPC_ET_W] =
          twr_word_q[col*COL_W+TOP_BYTE*EPC_ET_W+:EPC_ET_W];
      assign twr_in_bottom[col*EPC_ET_W+:EPC_ET_W] = twr_word_in[col*COL_W+:EPC_ET_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (aln_main_valid_i) begin
      twr_word_q <= twr_word_in;
    end
    if (twr_first_word) begin
      twr_below_q <= {ROW_W{1'b0}};
    end else if (twr_shift) begin
      twr_below_q <= twr_word_top;
    end
  end

  // halo row 32 and corner
  generate
    for (col = 0; col < EPC_HALO_COLS; col = col + 1) begin : g_halo_row
      localparam integer HALO_WORD = (col < EPC_COLS) ? col / EPC_ROWS_PER_WORD : CORNER_IDX;
      localparam [EPC_WORD_IDX_W-1:0] HALO_IDX = HALO_WORD[EPC_WORD_IDX_W-1:0];
      localparam integer HALO_BYTE = (col < EPC_COLS) ? col % EPC_ROWS_PER_WORD : 0;
      localparam integer HALO_LSB = EPC_LL_HALO_ROW * EPC_WORD_W + HALO_BYTE * EPC_ET_W;

      always @(posedge clk) begin
        if (aln_main_valid_i && aln_main_idx_i == HALO_IDX) begin
          twr_halo_row_q[col*EPC_ET_W+:EPC_ET_W] <= aln_main_data_i[HALO_LSB+:EPC_ET_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_last_q     <= 1'b0;
      twr_bx_q       <= 12'd0;
      twr_epoch_q    <= 4'd0;
      twr_degraded_q <= 1'b0;
    end else begin
      twr_last_q <= aln_main_valid_i & (aln_main_idx_i == LAST_IDX);
      if (aln_main_valid_i) begin
        twr_bx_q       <= aln_main_bx_i;
        twr_epoch_q    <= aln_main_epoch_i;
        twr_degraded_q <= aln_main_degraded_i;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group rows and masks
  // --------------------------------------------------------------------------
  wire [ROW_SLOTS*ROW_W-1:0] twr_rows_next;
  wire [          ROW_W-1:0] twr_top_row = twr_last_q ? twr_halo_row_q : twr_in_bottom;

  assign twr_rows_next[0+:ROW_W]                   = twr_below_q;
  assign twr_rows_next[(ROW_SLOTS-1)*ROW_W+:ROW_W] = twr_top_row;

  generate
    for (byte_idx = 0; byte_idx < EPC_ROWS_PER_WORD; byte_idx = byte_idx + 1) begin : g_mid_row
      for (col = 0; col < EPC_HALO_COLS; col = col + 1) begin : g_col
        assign twr_rows_next[(byte_idx+1)*ROW_W+col*EPC_ET_W+:EPC_ET_W] =
            twr_word_q[col*COL_W+byte_idx*EPC_ET_W+:EPC_ET_W];
      end
    end
  endgenerate

  // A zero row below the bank makes row -1 of group 0 read as cleared.
  wire [BANK_MASK_W-1:0] twr_right_bank = twr_epoch_q[0] ?
      cfg_join_right_i[BANK_MASK_W+:BANK_MASK_W] : cfg_join_right_i[0+:BANK_MASK_W];
  wire [BANK_MASK_W-1:0] twr_up_bank = twr_epoch_q[0] ?
      cfg_join_up_i[BANK_MASK_W+:BANK_MASK_W] : cfg_join_up_i[0+:BANK_MASK_W];
  wire [PAD_MASK_W-1:0] twr_right_pad = {twr_right_bank, {MASK_ROW_W{1'b0}}};
  wire [PAD_MASK_W-1:0] twr_up_pad = {twr_up_bank, {MASK_ROW_W{1'b0}}};
  wire [PAD_IDX_W-1:0] twr_mask_base = {1'b0, twr_group, {GROUP_SHIFT{1'b0}}};

  always @(posedge clk) begin
    if (twr_emit) begin
      twr_rows_o       <= twr_rows_next;
      twr_join_right_o <= twr_right_pad[twr_mask_base+:MASK_WIN_W];
      twr_join_up_o    <= twr_up_pad[twr_mask_base+:MASK_WIN_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_valid_o    <= 1'b0;
      twr_idx_o      <= 3'd0;
      twr_bx_o       <= 12'd0;
      twr_epoch_o    <= 4'd0;
      twr_degraded_o <= 1'b0;
    end else begin
      twr_valid_o <= twr_emit;
      if (twr_emit) begin
        twr_idx_o      <= twr_group;
        twr_bx_o       <= twr_bx_q;
        twr_epoch_o    <= twr_epoch_q;
        twr_degraded_o <= twr_degraded_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Preshower and bi-pad image
  // --------------------------------------------------------------------------
  // Words 1 to 7 are staged so that the image on the outputs holds while the
  // next crossing streams in.
  reg  [EPC_NUM_PSBP*PS_STAGE_W-1:0] twr_ps_stage_q;
  // The top 26 bits of the vector carry no cell.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [               PS_VEC_W-1:0] twr_ps_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               twr_ps_done = aln_main_valid_i & (aln_main_idx_i == LAST_IDX);

  generate
    for (lane = 0; lane < EPC_NUM_PSBP; lane = lane + 1) begin : g_ps_lane
      localparam integer LANE_LSB = (EPC_LL_PSBP0 + lane) * EPC_WORD_W;

      for (word = 0; word < EPC_PAYLOAD_WORDS - 1; word = word + 1) begin : g_word
        localparam [2:0] WORD_IDX = word;

        always @(posedge clk) begin
          if (aln_main_valid_i && aln_main_idx_i == WORD_IDX) begin
            twr_ps_stage_q[lane*PS_STAGE_W+word*EPC_WORD_W+:EPC_WORD_W] <=
                aln_main_data_i[LANE_LSB+:EPC_WORD_W];
          end
        end
      end

      assign twr_ps_vec[lane*PS_LANE_W+:PS_LANE_W] = {
        aln_main_data_i[LANE_LSB+:EPC_WORD_W], twr_ps_stage_q[lane*PS_STAGE_W+:PS_STAGE_W]
      };
    end
  endgenerate

  wire [EPC_PS_CELLS-1:0] twr_ps_next;
  wire [EPC_PS_CELLS-1:0] twr_bp_next;

  generate
    for (ps_cell = 0; ps_cell < EPC_PS_CELLS; ps_cell = ps_cell + 1) begin : g_cell
      assign twr_ps_next[ps_cell] = twr_ps_vec[2*ps_cell];
      assign twr_bp_next[ps_cell] = twr_ps_vec[2*ps_cell+1];
    end
  endgenerate

  always @(posedge clk) begin
    if (twr_ps_done) begin
      twr_ps_o <= twr_ps_next;
      twr_bp_o <= twr_bp_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_ps_valid_o <= 1'b0;
      twr_ps_bx_o    <= 12'd0;
    end else begin
      twr_ps_valid_o <= twr_ps_done;
      if (twr_ps_done) begin
        twr_ps_bx_o <= aln_main_bx_i;
      end
    end
  end

endmodule
