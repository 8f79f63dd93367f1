// ============================================================================
// epc_pi0.v : neutral-pion tag of the two leading photons
// ============================================================================

module epc_pi0 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        pid_pair_valid_i,
    input  wire [ 1:0] pid_pair_i,
    input  wire        pid_pair_bank_i,
    input  wire [19:0] pid_pair_et_i,
    input  wire [11:0] pid_pair_addr_i,
    input  wire [ 3:0] pid_pair_flags_i,
    input  wire [ 1:0] cfg_pi0_enable_i,
    input  wire [19:0] cfg_pi0_min_et_i,
    input  wire [61:0] cfg_pi0_mass_lo_i,
    input  wire [61:0] cfg_pi0_mass_hi_i,
    output reg         pi0_valid_o,
    output reg  [ 6:0] pi0_tag_o
);

  `include "epc_defs.vh"

  // verilog_format: off
  localparam integer              PAIR_BLOCKS  = 2;
  localparam integer              BLOCK_W      = 3;
  localparam integer              COL_W        = EPC_PI0_COL_W;
  localparam integer              ROW_W        = EPC_PI0_ROW_W;
  localparam integer              DIST_W       = EPC_PI0_DIST_W;
  localparam integer              PROD_W       = EPC_PI0_PROD_W;
  localparam integer              MASS_W       = EPC_PI0_MASS_W;
  localparam integer              TAG_W        = EPC_PI0_TAG_W;
  localparam [1:0]                LAST_PAIR    = 2'd3;
  localparam [EPC_FLAG_W-1:0]     PHOTON_FLAGS = 1 << EPC_FLAG_PHOTON;

  // photon record {valid, block, address, ET}
  localparam integer              PH_ET_LSB    = 0;
  localparam integer              PH_ADDR_LSB  = PH_ET_LSB + EPC_SUM_W;
  localparam integer              PH_BLOCK_LSB = PH_ADDR_LSB + EPC_ADDR_W;
  localparam integer              PH_VALID     = PH_BLOCK_LSB + BLOCK_W;
  localparam integer              PH_W         = PH_VALID + 1;
  localparam [PH_W-1:0]           PH_NONE      = {PH_W{1'b0}};
  // verilog_format: on

  integer blk;

  // A photon of a later block must be strictly higher to rank above one of
  // an earlier block, so ties go to the lower block.
  function automatic ranks_above;
    input [PH_W-1:0] later;
    input [PH_W-1:0] earlier;
    begin
      ranks_above = later[PH_VALID] &&
          (!earlier[PH_VALID] ||
           later[PH_ET_LSB+:EPC_SUM_W] > earlier[PH_ET_LSB+:EPC_SUM_W]);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 0: photons of the pair and the two leading photons
  // --------------------------------------------------------------------------
  wire [EPC_SUM_W-1:0] pi0_min_et_s0 = cfg_pi0_min_et_i[pid_pair_bank_i*EPC_SUM_W+:EPC_SUM_W];

  reg [PH_W-1:0] pi0_lead_q;
  reg [PH_W-1:0] pi0_partner_q;
  reg [PH_W*PAIR_BLOCKS-1:0] pi0_pair_s0;

  always @* begin
    for (blk = 0; blk < PAIR_BLOCKS; blk = blk + 1) begin
      pi0_pair_s0[blk*PH_W+:PH_W] = {
        pid_pair_flags_i[blk*EPC_FLAG_W+:EPC_FLAG_W] == PHOTON_FLAGS &&
            pid_pair_et_i[blk*EPC_SUM_W+:EPC_SUM_W] > pi0_min_et_s0,
        pid_pair_i,
        blk[0],
        pid_pair_addr_i[blk*EPC_ADDR_W+:EPC_ADDR_W],
        pid_pair_et_i[blk*EPC_SUM_W+:EPC_SUM_W]
      };
    end
  end

  wire [PH_W-1:0] pi0_even_s0 = pi0_pair_s0[0+:PH_W];
  wire [PH_W-1:0] pi0_odd_s0 = pi0_pair_s0[PH_W+:PH_W];

  // pair 0 starts the crossing afresh
  wire [PH_W-1:0] pi0_held_lead_s0 = pid_pair_i == 2'd0 ? PH_NONE : pi0_lead_q;
  wire [PH_W-1:0] pi0_held_partner_s0 = pid_pair_i == 2'd0 ? PH_NONE : pi0_partner_q;

  // All five comparisons are made on the unordered pair, so ordering and
  // merging wait for a single compare.
  wire pi0_odd_first_s0 = ranks_above(pi0_odd_s0, pi0_even_s0);
  wire pi0_even_over_lead_s0 = ranks_above(pi0_even_s0, pi0_held_lead_s0);
  wire pi0_odd_over_lead_s0 = ranks_above(pi0_odd_s0, pi0_held_lead_s0);
  wire pi0_even_over_partner_s0 = ranks_above(pi0_even_s0, pi0_held_partner_s0);
  wire pi0_odd_over_partner_s0 = ranks_above(pi0_odd_s0, pi0_held_partner_s0);

  // order the pair
  wire [PH_W-1:0] pi0_high_s0 = pi0_odd_first_s0 ? pi0_odd_s0 : pi0_even_s0;
  wire [PH_W-1:0] pi0_low_s0 = pi0_odd_first_s0 ? pi0_even_s0 : pi0_odd_s0;
  wire pi0_high_over_lead_s0 = pi0_odd_first_s0 ? pi0_odd_over_lead_s0 : pi0_even_over_lead_s0;
  wire pi0_low_over_lead_s0 = pi0_odd_first_s0 ? pi0_even_over_lead_s0 : pi0_odd_over_lead_s0;
  wire pi0_high_over_partner_s0 = pi0_odd_first_s0 ? pi0_odd_over_partner_s0 :
      pi0_even_over_partner_s0;

  // merge it with the held two
  reg [PH_W-1:0] pi0_lead_next_s0;
  reg [PH_W-1:0] pi0_partner_next_s0;

  always @* begin
    if (pi0_high_over_lead_s0) begin
      pi0_lead_next_s0 = pi0_high_s0;
      pi0_partner_next_s0 = pi0_low_over_lead_s0 ? pi0_low_s0 : pi0_held_lead_s0;
    end else begin
      pi0_lead_next_s0 = pi0_held_lead_s0;
      pi0_partner_next_s0 = pi0_high_over_partner_s0 ? pi0_high_s0 : pi0_held_partner_s0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: squared distance and ET product
  // --------------------------------------------------------------------------
  reg pi0_valid_s1;
  reg pi0_bank_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi0_valid_s1  <= 1'b0;
      pi0_bank_s1   <= 1'b0;
      pi0_lead_q    <= PH_NONE;
      pi0_partner_q <= PH_NONE;
    end else begin
      pi0_valid_s1 <= pid_pair_valid_i && pid_pair_i == LAST_PAIR;
      if (pid_pair_valid_i) begin
        pi0_bank_s1   <= pid_pair_bank_i;
        pi0_lead_q    <= pi0_lead_next_s0;
        pi0_partner_q <= pi0_partner_next_s0;
      end
    end
  end

  // tower column {block[0], address[2:0]}, row {block[2:1], address[5:3]}
  wire [BLOCK_W-1:0] pi0_lead_block_s1 = pi0_lead_q[PH_BLOCK_LSB+:BLOCK_W];
  wire [BLOCK_W-1:0] pi0_partner_block_s1 = pi0_partner_q[PH_BLOCK_LSB+:BLOCK_W];
  wire [EPC_ADDR_W-1:0] pi0_lead_addr_s1 = pi0_lead_q[PH_ADDR_LSB+:EPC_ADDR_W];
  wire [EPC_ADDR_W-1:0] pi0_partner_addr_s1 = pi0_partner_q[PH_ADDR_LSB+:EPC_ADDR_W];
  wire [COL_W-1:0] pi0_lead_col_s1 = {pi0_lead_block_s1[0], pi0_lead_addr_s1[2:0]};
  wire [COL_W-1:0] pi0_partner_col_s1 = {pi0_partner_block_s1[0], pi0_partner_addr_s1[2:0]};
  wire [ROW_W-1:0] pi0_lead_row_s1 = {pi0_lead_block_s1[2:1], pi0_lead_addr_s1[5:3]};
  wire [ROW_W-1:0] pi0_partner_row_s1 = {pi0_partner_block_s1[2:1], pi0_partner_addr_s1[5:3]};

  // The differences are taken as magnitudes. A signed column difference
  // of -15 held in four bits would read as 1.
  wire [ COL_W-1:0] pi0_dcol_s1 = pi0_lead_col_s1 > pi0_partner_col_s1 ?
      pi0_lead_col_s1 - pi0_partner_col_s1 : pi0_partner_col_s1 - pi0_lead_col_s1;
  wire [ ROW_W-1:0] pi0_drow_s1 = pi0_lead_row_s1 > pi0_partner_row_s1 ?
      pi0_lead_row_s1 - pi0_partner_row_s1 : pi0_partner_row_s1 - pi0_lead_row_s1;

  wire [DIST_W-1:0] pi0_dcol_wide_s1 = {{DIST_W - COL_W{1'b0}}, pi0_dcol_s1};
  wire [DIST_W-1:0] pi0_drow_wide_s1 = {{DIST_W - ROW_W{1'b0}}, pi0_drow_s1};
  wire [DIST_W-1:0] pi0_dist_s1 = pi0_dcol_wide_s1 * pi0_dcol_wide_s1 +
      pi0_drow_wide_s1 * pi0_drow_wide_s1;

  wire [PROD_W-1:0] pi0_lead_et_s1 = {{PROD_W - EPC_SUM_W{1'b0}}, pi0_lead_q[PH_ET_LSB+:EPC_SUM_W]};
  wire [PROD_W-1:0] pi0_partner_et_s1 = {
    {PROD_W - EPC_SUM_W{1'b0}}, pi0_partner_q[PH_ET_LSB+:EPC_SUM_W]
  };
  wire [PROD_W-1:0] pi0_prod_s1 = pi0_lead_et_s1 * pi0_partner_et_s1;

  // --------------------------------------------------------------------------
  // Stage 2: mass figure M
  // --------------------------------------------------------------------------
  reg pi0_valid_s2;
  reg pi0_bank_s2;
  reg pi0_pair_s2;
  reg [BLOCK_W-1:0] pi0_lead_block_s2;
  reg [BLOCK_W-1:0] pi0_partner_block_s2;
  reg [DIST_W-1:0] pi0_dist_s2;
  reg [PROD_W-1:0] pi0_prod_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi0_valid_s2 <= 1'b0;
      pi0_bank_s2  <= 1'b0;
      pi0_pair_s2  <= 1'b0;
    end else begin
      pi0_valid_s2 <= pi0_valid_s1;
      if (pi0_valid_s1) begin
        pi0_bank_s2 <= pi0_bank_s1;
        pi0_pair_s2 <= pi0_lead_q[PH_VALID] & pi0_partner_q[PH_VALID];
      end
    end
  end

  always @(posedge clk) begin
    if (pi0_valid_s1) begin
      pi0_lead_block_s2    <= pi0_lead_block_s1;
      pi0_partner_block_s2 <= pi0_partner_block_s1;
      pi0_dist_s2          <= pi0_dist_s1;
      pi0_prod_s2          <= pi0_prod_s1;
    end
  end

  wire [ MASS_W-1:0] pi0_prod_wide_s2 = {{MASS_W - PROD_W{1'b0}}, pi0_prod_s2};
  wire [ MASS_W-1:0] pi0_dist_wide_s2 = {{MASS_W - DIST_W{1'b0}}, pi0_dist_s2};
  wire [ MASS_W-1:0] pi0_mass_s2 = pi0_prod_wide_s2 * pi0_dist_wide_s2;

  // --------------------------------------------------------------------------
  // Stage 3: mass window
  // --------------------------------------------------------------------------
  reg                pi0_valid_s3;
  reg                pi0_bank_s3;
  reg                pi0_pair_s3;
  reg  [BLOCK_W-1:0] pi0_lead_block_s3;
  reg  [BLOCK_W-1:0] pi0_partner_block_s3;
  reg  [ MASS_W-1:0] pi0_mass_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi0_valid_s3 <= 1'b0;
      pi0_bank_s3  <= 1'b0;
      pi0_pair_s3  <= 1'b0;
    end else begin
      pi0_valid_s3 <= pi0_valid_s2;
      if (pi0_valid_s2) begin
        pi0_bank_s3 <= pi0_bank_s2;
        pi0_pair_s3 <= pi0_pair_s2;
      end
    end
  end

  always @(posedge clk) begin
    if (pi0_valid_s2) begin
      pi0_lead_block_s3    <= pi0_lead_block_s2;
      pi0_partner_block_s3 <= pi0_partner_block_s2;
      pi0_mass_s3          <= pi0_mass_s2;
    end
  end

  wire [MASS_W-1:0] pi0_mass_lo_s3 = cfg_pi0_mass_lo_i[pi0_bank_s3*MASS_W+:MASS_W];
  wire [MASS_W-1:0] pi0_mass_hi_s3 = cfg_pi0_mass_hi_i[pi0_bank_s3*MASS_W+:MASS_W];
  wire              pi0_tagged_s3 = cfg_pi0_enable_i[pi0_bank_s3] && pi0_pair_s3 &&
      pi0_mass_s3 >= pi0_mass_lo_s3 && pi0_mass_s3 <= pi0_mass_hi_s3;

  // --------------------------------------------------------------------------
  // Output: {tagged, lead block, partner block}, zero when not tagged
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi0_valid_o <= 1'b0;
      pi0_tag_o   <= {TAG_W{1'b0}};
    end else begin
      pi0_valid_o <= pi0_valid_s3;
      if (pi0_valid_s3) begin
        pi0_tag_o <= pi0_tagged_s3 ? {1'b1, pi0_lead_block_s3, pi0_partner_block_s3} :
            {TAG_W{1'b0}};
      end
    end
  end

endmodule
