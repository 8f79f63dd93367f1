// ============================================================================
// epc_cog.v : center-of-gravity offsets of the block maxima
// ============================================================================

module epc_cog (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        mxf_valid_i,
    input  wire [ 1:0] mxf_pair_i,
    input  wire [23:0] mxf_raw_i,
    input  wire [21:0] mxf_dx_i,
    input  wire [21:0] mxf_dy_i,
    // Only the bank bit of a pair's epoch is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 3:0] mxf_epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 1:0] cfg_cluster3_i,
    output reg         cog_valid_o,
    output reg  [ 2:0] cog_block_o,
    output reg  [ 7:0] cog_pos_o
);

  `include "epc_defs.vh"

  // verilog_format: off
  localparam integer     AXES        = 2;
  localparam integer     BLOCK_W     = 3;
  localparam integer     MAG_W       = EPC_COG_DIFF_W;
  // q = floor(2|N| / S) reaches 16 when |d| = S in 3x3 mode
  localparam integer     QUO_W       = 5;
  localparam integer     REM_W       = EPC_COG_RAW_W;
  localparam integer     TRIAL_W     = EPC_COG_NUM_W;
  // working word {remainder, dividend bits still to come, quotient bits}
  localparam integer     WORK_W      = REM_W + QUO_W;
  localparam integer     SHIFT_3X3   = 4;
  localparam integer     SHIFT_2X2   = 3;
  localparam integer     OFS_W       = EPC_COG_OFS_W;
  localparam [QUO_W-1:0] MAG_MAX_NEG = 5'd8;
  localparam [QUO_W-1:0] MAG_MAX_POS = 5'd7;
  // verilog_format: on

  integer axis;

  // One long-division step on the working word. The remainder stays below
  // the divisor, so the trial value fits TRIAL_W bits.
  function automatic [WORK_W-1:0] divide_step;
    input [WORK_W-1:0] work;
    input [REM_W-1:0] divisor;
    reg [TRIAL_W-1:0] trial;
    reg [  REM_W-1:0] rest;
    reg               fits;
    begin
      trial = work[WORK_W-1:QUO_W-1];
      rest = trial[REM_W-1:0] - divisor;
      fits = trial >= {1'b0, divisor};
      divide_step = {fits ? rest : trial[REM_W-1:0], work[QUO_W-2:0], fits};
    end
  endfunction

  // The dividend 2|N| is |d| shifted left by four in 3x3 mode and by three in
  // 2x2 mode, and its bits above the quotient start the remainder.
  function automatic [WORK_W-1:0] first_work;
    input [MAG_W-1:0] magnitude;
    input mode3;
    reg [MAG_W+SHIFT_3X3-1:0] dividend;
    begin
      if (mode3) dividend = {magnitude, {SHIFT_3X3{1'b0}}};
      else dividend = {1'b0, magnitude, {SHIFT_2X2{1'b0}}};
      first_work = {{WORK_W - MAG_W - SHIFT_3X3{1'b0}}, dividend};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 0: even block from the pair, odd block held one cycle
  // --------------------------------------------------------------------------
  reg                       cog_odd_q;
  reg  [               1:0] cog_odd_pair_q;
  reg  [ EPC_COG_RAW_W-1:0] cog_odd_raw_q;
  reg  [EPC_COG_DIFF_W-1:0] cog_odd_dx_q;
  reg  [EPC_COG_DIFF_W-1:0] cog_odd_dy_q;
  reg                       cog_odd_mode3_q;

  wire                      cog_mode3_in = mxf_epoch_i[0] ? cfg_cluster3_i[1] : cfg_cluster3_i[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cog_odd_q      <= 1'b0;
      cog_odd_pair_q <= 2'd0;
    end else begin
      cog_odd_q <= mxf_valid_i;
      if (mxf_valid_i) cog_odd_pair_q <= mxf_pair_i;
    end
  end

  always @(posedge clk) begin
    if (mxf_valid_i) begin
      cog_odd_raw_q   <= mxf_raw_i[EPC_COG_RAW_W+:EPC_COG_RAW_W];
      cog_odd_dx_q    <= mxf_dx_i[EPC_COG_DIFF_W+:EPC_COG_DIFF_W];
      cog_odd_dy_q    <= mxf_dy_i[EPC_COG_DIFF_W+:EPC_COG_DIFF_W];
      cog_odd_mode3_q <= cog_mode3_in;
    end
  end

  // A new pair takes the divider from a held odd block. Pairs of one schedule
  // crossing come two cycles apart, so only a restart can drop a block here.
  wire cog_valid_s0 = mxf_valid_i | cog_odd_q;
  wire [BLOCK_W-1:0] cog_block_s0 = mxf_valid_i ? {mxf_pair_i, 1'b0} : {cog_odd_pair_q, 1'b1};
  wire [REM_W-1:0] cog_raw_s0 = mxf_valid_i ? mxf_raw_i[0+:EPC_COG_RAW_W] : cog_odd_raw_q;
  wire [AXES*MAG_W-1:0]   cog_diff_s0 = mxf_valid_i ?
      {mxf_dy_i[0+:EPC_COG_DIFF_W], mxf_dx_i[0+:EPC_COG_DIFF_W]} : {cog_odd_dy_q, cog_odd_dx_q};
  wire cog_mode3_s0 = mxf_valid_i ? cog_mode3_in : cog_odd_mode3_q;

  // --------------------------------------------------------------------------
  // Stage 1: signs and magnitudes
  // --------------------------------------------------------------------------
  reg cog_valid_s1;
  reg [BLOCK_W-1:0] cog_block_s1;
  reg [REM_W-1:0] cog_raw_s1;
  reg [AXES*MAG_W-1:0] cog_diff_s1;
  reg cog_mode3_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cog_valid_s1 <= 1'b0;
      cog_block_s1 <= {BLOCK_W{1'b0}};
    end else begin
      cog_valid_s1 <= cog_valid_s0;
      if (cog_valid_s0) cog_block_s1 <= cog_block_s0;
    end
  end

  always @(posedge clk) begin
    if (cog_valid_s0) begin
      cog_raw_s1   <= cog_raw_s0;
      cog_diff_s1  <= cog_diff_s0;
      cog_mode3_s1 <= cog_mode3_s0;
    end
  end

  reg [       AXES-1:0] cog_neg_s1;
  reg [      MAG_W-1:0] cog_mag_s1;
  reg [AXES*WORK_W-1:0] cog_work_s1;

  always @* begin
    for (axis = 0; axis < AXES; axis = axis + 1) begin
      cog_neg_s1[axis] = cog_diff_s1[axis*MAG_W+MAG_W-1];
      cog_mag_s1 = cog_neg_s1[axis] ? -cog_diff_s1[axis*MAG_W+:MAG_W] :
          cog_diff_s1[axis*MAG_W+:MAG_W];
      cog_work_s1[axis*WORK_W+:WORK_W] = first_work(cog_mag_s1, cog_mode3_s1);
    end
  end

  // --------------------------------------------------------------------------
  // Stages 2 to 4: quotient bits 4 and 3, 2 and 1, then 0
  // --------------------------------------------------------------------------
  reg                   cog_valid_s2;
  reg                   cog_valid_s3;
  reg                   cog_valid_s4;
  reg [    BLOCK_W-1:0] cog_block_s2;
  reg [    BLOCK_W-1:0] cog_block_s3;
  reg [    BLOCK_W-1:0] cog_block_s4;
  reg [      REM_W-1:0] cog_raw_s2;
  reg [      REM_W-1:0] cog_raw_s3;
  reg [      REM_W-1:0] cog_raw_s4;
  reg [       AXES-1:0] cog_neg_s2;
  reg [       AXES-1:0] cog_neg_s3;
  reg [       AXES-1:0] cog_neg_s4;
  reg [AXES*WORK_W-1:0] cog_work_s2;
  reg [AXES*WORK_W-1:0] cog_work_s3;
  reg [AXES*WORK_W-1:0] cog_work_s4;
  reg [AXES*WORK_W-1:0] cog_next_s2;
  reg [AXES*WORK_W-1:0] cog_next_s3;
  reg [AXES*WORK_W-1:0] cog_next_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cog_valid_s2 <= 1'b0;
      cog_valid_s3 <= 1'b0;
      cog_valid_s4 <= 1'b0;
      cog_block_s2 <= {BLOCK_W{1'b0}};
      cog_block_s3 <= {BLOCK_W{1'b0}};
      cog_block_s4 <= {BLOCK_W{1'b0}};
    end else begin
      cog_valid_s2 <= cog_valid_s1;
      cog_valid_s3 <= cog_valid_s2;
      cog_valid_s4 <= cog_valid_s3;
      if (cog_valid_s1) cog_block_s2 <= cog_block_s1;
      if (cog_valid_s2) cog_block_s3 <= cog_block_s2;
      if (cog_valid_s3) cog_block_s4 <= cog_block_s3;
    end
  end

  always @(posedge clk) begin
    if (cog_valid_s1) begin
      cog_raw_s2  <= cog_raw_s1;
      cog_neg_s2  <= cog_neg_s1;
      cog_work_s2 <= cog_work_s1;
    end
    if (cog_valid_s2) begin
      cog_raw_s3  <= cog_raw_s2;
      cog_neg_s3  <= cog_neg_s2;
      cog_work_s3 <= cog_next_s2;
    end
    if (cog_valid_s3) begin
      cog_raw_s4  <= cog_raw_s3;
      cog_neg_s4  <= cog_neg_s3;
      cog_work_s4 <= cog_next_s3;
    end
  end

  always @* begin
    for (axis = 0; axis < AXES; axis = axis + 1) begin
      cog_next_s2[axis*WORK_W+:WORK_W] =
          divide_step(divide_step(cog_work_s2[axis*WORK_W+:WORK_W], cog_raw_s2), cog_raw_s2);
      cog_next_s3[axis*WORK_W+:WORK_W] =
          divide_step(divide_step(cog_work_s3[axis*WORK_W+:WORK_W], cog_raw_s3), cog_raw_s3);
      cog_next_s4[axis*WORK_W+:WORK_W] = divide_step(cog_work_s4[axis*WORK_W+:WORK_W], cog_raw_s4);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: rounding, (q + 1) >> 1
  // --------------------------------------------------------------------------
  reg                  cog_valid_s5;
  reg [   BLOCK_W-1:0] cog_block_s5;
  reg                  cog_zero_s5;
  reg [      AXES-1:0] cog_neg_s5;
  reg [AXES*QUO_W-1:0] cog_mag_s5;
  reg [AXES*QUO_W-1:0] cog_round_s4;
  reg [     QUO_W-1:0] cog_quo_s4;

  always @* begin
    for (axis = 0; axis < AXES; axis = axis + 1) begin
      cog_quo_s4 = cog_next_s4[axis*WORK_W+:QUO_W];
      cog_round_s4[axis*QUO_W+:QUO_W] = {1'b0, cog_quo_s4[QUO_W-1:1]} + {{QUO_W - 1{1'b0}}, cog_quo_s4[0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cog_valid_s5 <= 1'b0;
      cog_block_s5 <= {BLOCK_W{1'b0}};
    end else begin
      cog_valid_s5 <= cog_valid_s4;
      if (cog_valid_s4) cog_block_s5 <= cog_block_s4;
    end
  end

  always @(posedge clk) begin
    if (cog_valid_s4) begin
      cog_zero_s5 <= cog_raw_s4 == {REM_W{1'b0}};
      cog_neg_s5  <= cog_neg_s4;
      cog_mag_s5  <= cog_round_s4;
    end
  end

  // --------------------------------------------------------------------------
  // Output: sign, range and raw sum 0
  // --------------------------------------------------------------------------
  // A qualified maximum stays within 6 eighths, but |N| = 8S gives +8 and
  // numerators beyond the cluster rules give more, so the offsets are held
  // to -8 and +7 rather than wrapped.
  reg [AXES*OFS_W-1:0] cog_pos_s5;
  reg [     QUO_W-1:0] cog_axis_mag_s5;

  always @* begin
    for (axis = 0; axis < AXES; axis = axis + 1) begin
      cog_axis_mag_s5 = cog_mag_s5[axis*QUO_W+:QUO_W];
      if (cog_zero_s5) begin
        cog_pos_s5[axis*OFS_W+:OFS_W] = {OFS_W{1'b0}};
      end else if (cog_neg_s5[axis]) begin
        if (cog_axis_mag_s5 > MAG_MAX_NEG) cog_axis_mag_s5 = MAG_MAX_NEG;
        cog_pos_s5[axis*OFS_W+:OFS_W] = -cog_axis_mag_s5[OFS_W-1:0];
      end else begin
        if (cog_axis_mag_s5 > MAG_MAX_POS) cog_axis_mag_s5 = MAG_MAX_POS;
        cog_pos_s5[axis*OFS_W+:OFS_W] = cog_axis_mag_s5[OFS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cog_valid_o <= 1'b0;
      cog_block_o <= {BLOCK_W{1'b0}};
      cog_pos_o   <= {AXES * OFS_W{1'b0}};
    end else begin
      cog_valid_o <= cog_valid_s5;
      if (cog_valid_s5) begin
        cog_block_o <= cog_block_s5;
        cog_pos_o   <= cog_pos_s5;
      end
    end
  end

endmodule
