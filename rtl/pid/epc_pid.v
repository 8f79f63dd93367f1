// ============================================================================
// epc_pid.v : photon and electron flags, erase and crossing result
// ============================================================================

module epc_pid (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          main_first_i,
    input  wire [  11:0] main_bx_i,
    input  wire [   3:0] main_epoch_i,
    input  wire          main_degraded_i,
    input  wire          mxf_valid_i,
    input  wire [   1:0] mxf_pair_i,
    input  wire [  19:0] mxf_et_i,
    input  wire [  11:0] mxf_addr_i,
    input  wire [   3:0] mxf_quad_i,
    input  wire [  11:0] mxf_bx_i,
    // Only the bank bit of a pair's epoch is read, because the header comes
    // from the main stream.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   3:0] mxf_epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          mxf_degraded_i,
    input  wire          cog_valid_i,
    input  wire [   2:0] cog_block_i,
    input  wire [   7:0] cog_pos_i,
    input  wire          pi0_valid_i,
    input  wire [   6:0] pi0_tag_i,
    // The image strobe and BX are checked against the lookups by the bound
    // checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire          twr_ps_valid_i,
    input  wire [  11:0] twr_ps_bx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 626:0] twr_ps_i,
    input  wire [ 626:0] twr_bp_i,
    input  wire [   3:0] cfg_chip_mode_i,
    input  wire [   1:0] cfg_erase_i,
    input  wire [   1:0] cfg_polarity_i,
    input  wire [1535:0] cfg_pid_lut_i,
    output reg           pid_valid_o,
    output wire [ 255:0] pid_max_payload_o,
    output wire [ 255:0] pid_unerased_payload_o,
    output reg  [  11:0] pid_bx_o,
    output reg  [   3:0] pid_epoch_o,
    output reg           pid_degraded_o,
    output reg           pid_parity_err_o,
    output reg           pid_parity_bank_o,
    output reg  [   7:0] pid_parity_addr_o,
    output reg           pid_pair_valid_o,
    output reg  [   1:0] pid_pair_o,
    output reg           pid_pair_bank_o,
    output reg  [  19:0] pid_pair_et_o,
    output reg  [  11:0] pid_pair_addr_o,
    output reg  [   3:0] pid_pair_flags_o
);

  `include "epc_defs.vh"

  localparam integer PAIR_BLOCKS = 2;
  localparam integer CELLS = 4;
  localparam integer LUT_ADDR_W = 8;
  localparam integer LUT_ENTRY_W = 3;
  localparam integer LUT_PARITY_BIT = 2;
  localparam integer BLOCK_ROW_W = 3;

  // result fields kept per block
  localparam integer RES_W = EPC_MAX_WORD_W + 1;
  localparam integer RES_ERASE_BIT = EPC_MAX_WORD_W;

  // The image is padded by one row below (y = -1) and one column on the left
  // (x = -2), so cells outside the preshower plane read as zero.
  localparam integer PAD_COLS = EPC_PS_COLS + 1;
  localparam integer PAD_ROWS = EPC_PS_ROWS + 1;
  localparam integer PAD_CELLS = PAD_COLS * PAD_ROWS;
  localparam integer WIN_ROWS = EPC_BLOCK_DIM + 2;

  // result strobe, main stream word 1 to the result
  localparam integer STROBE_DELAY = EPC_RES_OFS - EPC_MAIN_W1_OFS;

  // crossing header {BX, epoch, degraded}, and the cycle of pair 0 in stage 2
  localparam integer HDR_W = EPC_BX_W + EPC_EPOCH_W + 1;
  localparam integer HDR_DEPTH = STROBE_DELAY - 1;
  localparam integer PAIR0_CYCLE = EPC_MXF_PAIR0_OFS + 2 - EPC_MAIN_W1_OFS;

  integer                              blk;
  integer                              row;
  integer                              col;
  integer                              pos;
  integer                              pair;
  integer                              block;

  // --------------------------------------------------------------------------
  // Stage 1: block pair in
  // --------------------------------------------------------------------------
  reg                                  pid_valid_s1;
  reg     [                       1:0] pid_pair_s1;
  reg     [ PAIR_BLOCKS*EPC_SUM_W-1:0] pid_et_s1;
  reg     [PAIR_BLOCKS*EPC_ADDR_W-1:0] pid_addr_s1;
  reg     [PAIR_BLOCKS*EPC_QUAD_W-1:0] pid_quad_s1;
  reg     [              EPC_BX_W-1:0] pid_bx_s1;
  reg                                  pid_bank_s1;
  reg                                  pid_degraded_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_valid_s1 <= 1'b0;
      pid_pair_s1  <= 2'd0;
    end else begin
      pid_valid_s1 <= mxf_valid_i;
      if (mxf_valid_i) pid_pair_s1 <= mxf_pair_i;
    end
  end

  always @(posedge clk) begin
    if (mxf_valid_i) begin
      pid_et_s1       <= mxf_et_i;
      pid_addr_s1     <= mxf_addr_i;
      pid_quad_s1     <= mxf_quad_i;
      pid_bx_s1       <= mxf_bx_i;
      pid_bank_s1     <= mxf_epoch_i[0];
      pid_degraded_s1 <= mxf_degraded_i;
    end
  end

  // --------------------------------------------------------------------------
  // Cell gather and electron match
  // --------------------------------------------------------------------------
  // The image is read straight from the tower unit, which holds it until the
  // next crossing's last word. The block pairs are read in the second to the
  // eighth cycle after the image is loaded, and the next image is loaded in
  // the tenth, so the gather must not move later.
  wire [                       1:0] pid_mode_s1 = cfg_chip_mode_i[pid_bank_s1*2+:2];
  wire                              pid_bend_left_s1 = cfg_polarity_i[pid_bank_s1];

  reg  [             PAD_CELLS-1:0] pid_pad_ps_s1;
  reg  [             PAD_CELLS-1:0] pid_pad_bp_s1;
  reg  [     WIN_ROWS*PAD_COLS-1:0] pid_win_ps_s1;
  reg  [     WIN_ROWS*PAD_COLS-1:0] pid_win_bp_s1;
  reg  [            2*PAD_COLS-1:0] pid_rows_ps_s1;
  reg  [            2*PAD_COLS-1:0] pid_rows_bp_s1;
  reg  [              PAD_COLS-1:0] pid_low_ps_s1;
  reg  [              PAD_COLS-1:0] pid_low_bp_s1;
  reg  [              PAD_COLS-1:0] pid_high_ps_s1;
  reg  [              PAD_COLS-1:0] pid_high_bp_s1;
  reg  [                       7:0] pid_near_ps_s1;
  reg  [                       7:0] pid_near_bp_s1;
  reg  [             BLOCK_ROW_W:0] pid_win_row_s1;
  reg  [                       4:0] pid_win_col_s1;
  reg  [                 CELLS-1:0] pid_cell_ps_s1;
  reg  [                 CELLS-1:0] pid_cell_match_s1;
  reg  [PAIR_BLOCKS*LUT_ADDR_W-1:0] pid_lut_addr_s1;
  reg  [           PAIR_BLOCKS-1:0] pid_lookup_s1;

  always @* begin
    for (row = 0; row < PAD_ROWS; row = row + 1) begin
      for (col = 0; col < PAD_COLS; col = col + 1) begin
        if (row == 0 || col == 0) begin
          pid_pad_ps_s1[row*PAD_COLS+col] = 1'b0;
          pid_pad_bp_s1[row*PAD_COLS+col] = 1'b0;
        end else begin
          pid_pad_ps_s1[row*PAD_COLS+col] = twr_ps_i[(row-1)*EPC_PS_COLS+col-1];
          pid_pad_bp_s1[row*PAD_COLS+col] = twr_bp_i[(row-1)*EPC_PS_COLS+col-1];
        end
      end
    end

    // rows 8p-1 to 8p+8 cover every cell of block row p
    pid_win_ps_s1 = pid_pad_ps_s1[pid_pair_s1*EPC_BLOCK_DIM*PAD_COLS+:WIN_ROWS*PAD_COLS];
    pid_win_bp_s1 = pid_pad_bp_s1[pid_pair_s1*EPC_BLOCK_DIM*PAD_COLS+:WIN_ROWS*PAD_COLS];

    for (blk = 0; blk < PAIR_BLOCKS; blk = blk + 1) begin
      // anchor row in the window, and the column left of the anchor
      pid_win_row_s1 = {1'b0, pid_addr_s1[blk*EPC_ADDR_W+BLOCK_ROW_W+:BLOCK_ROW_W]} +
          {3'd0, pid_quad_s1[blk*EPC_QUAD_W+1]};
      pid_win_col_s1 = {1'b0, blk[0], pid_addr_s1[blk*EPC_ADDR_W+:BLOCK_ROW_W]} +
          {4'd0, pid_quad_s1[blk*EPC_QUAD_W]};

      pid_rows_ps_s1 = pid_win_ps_s1[pid_win_row_s1*PAD_COLS+:2*PAD_COLS];
      pid_rows_bp_s1 = pid_win_bp_s1[pid_win_row_s1*PAD_COLS+:2*PAD_COLS];
      {pid_high_ps_s1, pid_low_ps_s1} = pid_rows_ps_s1;
      {pid_high_bp_s1, pid_low_bp_s1} = pid_rows_bp_s1;
      pid_near_ps_s1 = {pid_high_ps_s1[pid_win_col_s1+:4], pid_low_ps_s1[pid_win_col_s1+:4]};
      pid_near_bp_s1 = {pid_high_bp_s1[pid_win_col_s1+:4], pid_low_bp_s1[pid_win_col_s1+:4]};

      // cell i sits at column 1 + i[0] and row i[1] of the 4 x 2 neighbourhood
      for (pos = 0; pos < CELLS; pos = pos + 1) begin
        pid_cell_ps_s1[pos] = pid_near_ps_s1[pos[1]*4+1+pos[0]];
        pid_cell_match_s1[pos] = pid_near_ps_s1[pos[1]*4+1+pos[0]] &
            (pid_near_bp_s1[pos[1]*4+1+pos[0]] |
             (pid_bend_left_s1 ? pid_near_bp_s1[pos[1]*4+pos[0]] :
                                 pid_near_bp_s1[pos[1]*4+2+pos[0]]));
      end

      pid_lut_addr_s1[blk*LUT_ADDR_W+:LUT_ADDR_W] = {pid_cell_match_s1, pid_cell_ps_s1};
      pid_lookup_s1[blk] = pid_mode_s1 == EPC_MODE_ECAL &&
          pid_et_s1[blk*EPC_SUM_W+:EPC_SUM_W] != {EPC_SUM_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: LUT read, parity and erase
  // --------------------------------------------------------------------------
  reg                              pid_valid_s2;
  reg [                       1:0] pid_pair_s2;
  reg [ PAIR_BLOCKS*EPC_SUM_W-1:0] pid_et_s2;
  reg [PAIR_BLOCKS*EPC_ADDR_W-1:0] pid_addr_s2;
  reg [PAIR_BLOCKS*LUT_ADDR_W-1:0] pid_lut_addr_s2;
  reg [           PAIR_BLOCKS-1:0] pid_lookup_s2;
  // The pair BX is checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [              EPC_BX_W-1:0] pid_bx_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                              pid_bank_s2;
  reg                              pid_degraded_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_valid_s2  <= 1'b0;
      pid_pair_s2   <= 2'd0;
      pid_lookup_s2 <= {PAIR_BLOCKS{1'b0}};
    end else begin
      pid_valid_s2 <= pid_valid_s1;
      if (pid_valid_s1) begin
        pid_pair_s2   <= pid_pair_s1;
        pid_lookup_s2 <= pid_lookup_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (pid_valid_s1) begin
      pid_et_s2       <= pid_et_s1;
      pid_addr_s2     <= pid_addr_s1;
      pid_lut_addr_s2 <= pid_lut_addr_s1;
      pid_bx_s2       <= pid_bx_s1;
      pid_bank_s2     <= pid_bank_s1;
      pid_degraded_s2 <= pid_degraded_s1;
    end
  end

  wire                         pid_ecal_s2 = cfg_chip_mode_i[pid_bank_s2*2+:2] == EPC_MODE_ECAL;
  wire                         pid_erase_en_s2 = pid_ecal_s2 & cfg_erase_i[pid_bank_s2];

  reg  [      LUT_ENTRY_W-1:0] pid_entry_s2;
  reg  [       EPC_FLAG_W-1:0] pid_flags_s2;
  reg  [      PAIR_BLOCKS-1:0] pid_par_err_s2;
  reg  [PAIR_BLOCKS*RES_W-1:0] pid_res_s2;

  always @* begin
    for (blk = 0; blk < PAIR_BLOCKS; blk = blk + 1) begin
      pid_entry_s2 = cfg_pid_lut_i[{
        pid_bank_s2, pid_lut_addr_s2[blk*LUT_ADDR_W+:LUT_ADDR_W]
      }*LUT_ENTRY_W+:LUT_ENTRY_W];

      pid_par_err_s2[blk] = pid_lookup_s2[blk] &
          (pid_entry_s2[LUT_PARITY_BIT] != ^pid_entry_s2[EPC_FLAG_W-1:0]);
      if (pid_lookup_s2[blk] && !pid_par_err_s2[blk]) pid_flags_s2 = pid_entry_s2[EPC_FLAG_W-1:0];
      else pid_flags_s2 = {EPC_FLAG_W{1'b0}};

      pid_res_s2[blk*RES_W+:RES_W] = {
        pid_erase_en_s2 && pid_flags_s2 == {EPC_FLAG_W{1'b0}},
        pid_flags_s2,
        pid_addr_s2[blk*EPC_ADDR_W+:EPC_ADDR_W],
        pid_et_s2[blk*EPC_SUM_W+:EPC_SUM_W]
      };
    end
  end

  // parity report, lower block first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_parity_err_o  <= 1'b0;
      pid_parity_bank_o <= 1'b0;
      pid_parity_addr_o <= {LUT_ADDR_W{1'b0}};
    end else begin
      pid_parity_err_o <= pid_valid_s2 && pid_par_err_s2 != {PAIR_BLOCKS{1'b0}};
      if (pid_valid_s2 && pid_par_err_s2 != {PAIR_BLOCKS{1'b0}}) begin
        pid_parity_bank_o <= pid_bank_s2;
        pid_parity_addr_o <= pid_par_err_s2[0] ? pid_lut_addr_s2[0+:LUT_ADDR_W] :
            pid_lut_addr_s2[LUT_ADDR_W+:LUT_ADDR_W];
      end
    end
  end

  // pair with its final flags, for epc_pi0
  reg [PAIR_BLOCKS*EPC_FLAG_W-1:0] pid_final_flags_s2;

  always @* begin
    for (blk = 0; blk < PAIR_BLOCKS; blk = blk + 1) begin
      pid_final_flags_s2[blk*EPC_FLAG_W+:EPC_FLAG_W] =
          pid_res_s2[blk*RES_W+EPC_MAX_FLAG_LSB+:EPC_FLAG_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_pair_valid_o <= 1'b0;
      pid_pair_o       <= 2'd0;
      pid_pair_bank_o  <= 1'b0;
    end else begin
      pid_pair_valid_o <= pid_valid_s2;
      if (pid_valid_s2) begin
        pid_pair_o      <= pid_pair_s2;
        pid_pair_bank_o <= pid_bank_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (pid_valid_s2) begin
      pid_pair_et_o    <= pid_et_s2;
      pid_pair_addr_o  <= pid_addr_s2;
      pid_pair_flags_o <= pid_final_flags_s2;
    end
  end

  // --------------------------------------------------------------------------
  // Crossing header
  // --------------------------------------------------------------------------
  // After a timeline restart the next crossing can start fewer than ten cycles
  // after this one, and its last pair then lands before this crossing's
  // strobe, or this crossing has no last pair at all. The header of the
  // index-0 word therefore shifts down a chain every cycle, and entry c - 1
  // holds it in cycle c of its crossing. Pairs come at a fixed cycle of their
  // own crossing, so each ORs its degraded bit and parity errors into the
  // entry that its crossing holds then.
  reg  [HDR_DEPTH*HDR_W-1:0] pid_header_q;
  reg  [HDR_DEPTH*HDR_W-1:0] pid_header_next;
  wire                       pid_pair_bad_s2 = pid_degraded_s2 | (|pid_par_err_s2);

  always @* begin
    pid_header_next = {
      pid_header_q[0+:(HDR_DEPTH-1)*HDR_W], main_bx_i, main_epoch_i, main_degraded_i
    };
    for (pair = 0; pair < EPC_NUM_BLOCKS / PAIR_BLOCKS; pair = pair + 1) begin
      if (pid_valid_s2 && pid_pair_s2 == pair[1:0] && pid_pair_bad_s2)
        pid_header_next[(PAIR0_CYCLE+2*pair)*HDR_W] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pid_header_q <= {HDR_DEPTH * HDR_W{1'b0}};
    else pid_header_q <= pid_header_next;
  end

  wire [               HDR_W-1:0] pid_header_s26 = pid_header_q[(HDR_DEPTH-1)*HDR_W+:HDR_W];

  // --------------------------------------------------------------------------
  // Crossing assembly
  // --------------------------------------------------------------------------
  // The next crossing's first pairs arrive before this crossing's strobe, so
  // the last pair moves the whole crossing into its own completed register.
  reg  [EPC_NUM_BLOCKS*RES_W-1:0] pid_work_q;
  reg  [EPC_NUM_BLOCKS*RES_W-1:0] pid_work_next_s2;
  wire                            pid_last_pair_s2 = pid_valid_s2 && pid_pair_s2 == 2'd3;

  always @* begin
    pid_work_next_s2 = pid_work_q;
    pid_work_next_s2[pid_pair_s2*PAIR_BLOCKS*RES_W+:PAIR_BLOCKS*RES_W] = pid_res_s2;
  end

  always @(posedge clk) begin
    if (pid_valid_s2) pid_work_q <= pid_work_next_s2;
  end

  reg [EPC_NUM_BLOCKS*RES_W-1:0] pid_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pid_done_q <= {EPC_NUM_BLOCKS * RES_W{1'b0}};
    else if (pid_last_pair_s2) pid_done_q <= pid_work_next_s2;
  end

  // --------------------------------------------------------------------------
  // Offsets of the crossing
  // --------------------------------------------------------------------------
  // Block b comes from epc_cog at a fixed cycle of its own crossing, and the
  // next crossing's first blocks arrive before this crossing's strobe, so the
  // last block moves the offsets into a completed register of their own.
  // After a restart a later crossing can only write a block after the
  // earlier crossing's block of the same number.
  localparam integer WORK_BLOCKS = EPC_NUM_BLOCKS - 1;
  localparam [2:0] LAST_BLOCK = 3'd7;

  reg  [   WORK_BLOCKS*EPC_MAX_POS_W-1:0] pid_pos_work_q;
  reg  [EPC_NUM_BLOCKS*EPC_MAX_POS_W-1:0] pid_pos_done_q;
  wire                                    pid_pos_last = cog_valid_i && cog_block_i == LAST_BLOCK;

  always @(posedge clk) begin
    for (block = 0; block < WORK_BLOCKS; block = block + 1) begin
      if (cog_valid_i && cog_block_i == block[2:0])
        pid_pos_work_q[block*EPC_MAX_POS_W+:EPC_MAX_POS_W] <= cog_pos_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pid_pos_done_q <= {EPC_NUM_BLOCKS * EPC_MAX_POS_W{1'b0}};
    else if (pid_pos_last) pid_pos_done_q <= {cog_pos_i, pid_pos_work_q};
  end

  // --------------------------------------------------------------------------
  // Neutral-pion tag of the crossing
  // --------------------------------------------------------------------------
  // The tag comes from epc_pi0 at a fixed cycle of its own crossing, after
  // the flags and before the next crossing's tag, and is held for the strobe
  // as the offsets are.
  reg [EPC_PI0_TAG_W-1:0] pid_tag_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pid_tag_done_q <= {EPC_PI0_TAG_W{1'b0}};
    else if (pi0_valid_i) pid_tag_done_q <= pi0_tag_i;
  end

  // bits 29:26 of every word, {partner block, PI0_LEAD}
  localparam integer TAG_BLOCK_W = 3;
  localparam integer TAGGED_BIT = 2 * TAG_BLOCK_W;

  wire [TAG_BLOCK_W-1:0] pid_tag_lead = pid_tag_done_q[TAG_BLOCK_W+:TAG_BLOCK_W];
  wire [TAG_BLOCK_W-1:0] pid_tag_partner = pid_tag_done_q[0+:TAG_BLOCK_W];
  reg [EPC_NUM_BLOCKS*EPC_MAX_PI0_W-1:0] pid_tag_words;

  always @* begin
    for (block = 0; block < EPC_NUM_BLOCKS; block = block + 1) begin
      if (pid_tag_done_q[TAGGED_BIT] && pid_tag_lead == block[2:0])
        pid_tag_words[block*EPC_MAX_PI0_W+:EPC_MAX_PI0_W] = {pid_tag_partner, 1'b1};
      else pid_tag_words[block*EPC_MAX_PI0_W+:EPC_MAX_PI0_W] = {EPC_MAX_PI0_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Result strobe
  // --------------------------------------------------------------------------
  reg  [STROBE_DELAY-2:0] pid_first_dly_q;
  wire                    pid_strobe_next = pid_first_dly_q[STROBE_DELAY-2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pid_first_dly_q <= {(STROBE_DELAY - 1) {1'b0}};
    else pid_first_dly_q <= {pid_first_dly_q[STROBE_DELAY-3:0], main_first_i};
  end

  reg [        EPC_NUM_BLOCKS*RES_W-1:0] pid_out_q;
  reg [EPC_NUM_BLOCKS*EPC_MAX_POS_W-1:0] pid_out_pos_q;
  reg [EPC_NUM_BLOCKS*EPC_MAX_PI0_W-1:0] pid_out_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pid_valid_o    <= 1'b0;
      pid_out_q      <= {EPC_NUM_BLOCKS * RES_W{1'b0}};
      pid_out_pos_q  <= {EPC_NUM_BLOCKS * EPC_MAX_POS_W{1'b0}};
      pid_out_tag_q  <= {EPC_NUM_BLOCKS * EPC_MAX_PI0_W{1'b0}};
      pid_bx_o       <= {EPC_BX_W{1'b0}};
      pid_epoch_o    <= {EPC_EPOCH_W{1'b0}};
      pid_degraded_o <= 1'b0;
    end else begin
      pid_valid_o <= pid_strobe_next;
      if (pid_strobe_next) begin
        pid_out_q <= pid_done_q;
        pid_out_pos_q <= pid_pos_done_q;
        pid_out_tag_q <= pid_tag_words;
        {pid_bx_o, pid_epoch_o, pid_degraded_o} <= pid_header_s26;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Maxima words
  // --------------------------------------------------------------------------
  // An erased maximum is sent with ET 0 and zero offsets. A tag never sits
  // on an erased maximum, because the lead carries the photon flag.
  localparam integer FREE_W = EPC_WORD_W - EPC_MAX_PI0_LSB - EPC_MAX_PI0_W;

  genvar word;
  generate
    for (word = 0; word < EPC_NUM_BLOCKS; word = word + 1) begin : g_word
      wire [        RES_W-1:0] res = pid_out_q[word*RES_W+:RES_W];
      wire [EPC_MAX_POS_W-1:0] position = pid_out_pos_q[word*EPC_MAX_POS_W+:EPC_MAX_POS_W];
      wire [EPC_MAX_PI0_W-1:0] tag = pid_out_tag_q[word*EPC_MAX_PI0_W+:EPC_MAX_PI0_W];

      assign pid_unerased_payload_o[word*EPC_WORD_W+:EPC_WORD_W] = {
        {FREE_W{1'b0}}, tag, position, res[EPC_MAX_WORD_W-1:0]
      };
      assign pid_max_payload_o[word*EPC_WORD_W+:EPC_WORD_W] = {
        {FREE_W{1'b0}},
        tag,
        res[RES_ERASE_BIT] ? {EPC_MAX_POS_W{1'b0}} : position,
        res[EPC_MAX_WORD_W-1:EPC_MAX_ET_LSB+EPC_SUM_W],
        res[RES_ERASE_BIT] ? {EPC_SUM_W{1'b0}} : res[EPC_MAX_ET_LSB+:EPC_SUM_W]
      };
    end
  endgenerate

endmodule
