// ============================================================================
// epc_align.v : delay buffers, lane remap and crossing release
// ============================================================================

module epc_align #(
    parameter integer LANES = 24
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // receiver write ports
    input  wire [    LANES-1:0] rx_buf_we_i,
    input  wire [  LANES*7-1:0] rx_buf_waddr_i,
    input  wire [ LANES*64-1:0] rx_buf_wdata_i,
    input  wire [    LANES-1:0] rx_tag_we_i,
    input  wire [  LANES*5-1:0] rx_tag_waddr_i,
    input  wire [ LANES*46-1:0] rx_tag_wdata_i,
    input  wire [ LANES*32-1:0] rx_slot_valid_i,
    // crossing timeline
    input  wire [         15:0] bxt_offsets_i,
    input  wire                 bxt_odd_i,
    input  wire [          2:0] bxt_select_i,
    input  wire [         11:0] bxt_left_bx_i,
    input  wire [          4:0] bxt_left_seq_i,
    input  wire [         11:0] bxt_down_bx_i,
    input  wire [          4:0] bxt_down_seq_i,
    input  wire [         11:0] bxt_main_bx_i,
    input  wire [          4:0] bxt_main_seq_i,
    input  wire [          3:0] bxt_tag_re_i,
    input  wire [         19:0] bxt_tag_raddr_i,
    input  wire                 bxt_disturbed_i,
    input  wire                 bxt_discard_i,
    // configuration
    input  wire [          3:0] cfg_left_epoch_i,
    input  wire [          3:0] cfg_down_epoch_i,
    input  wire [          3:0] cfg_main_epoch_i,
    input  wire [          3:0] cfg_chip_mode_i,
    input  wire [  2*LANES-1:0] cfg_lane_enable_i,
    input  wire [2*LANES*5-1:0] cfg_remap_i,
    input  wire [          1:0] cfg_failover_en_i,
    input  wire [          9:0] cfg_spare_lane_i,
    input  wire [          1:0] cfg_spare_en_i,
    input  wire                 cfg_failover_clear_i,
    input  wire [    LANES-1:0] cfg_cnt_clear_i,
    // failover counters
    output wire [ LANES*16-1:0] aln_cnt_failover_o,
    // main release stream
    output wire                 aln_main_valid_o,
    output wire [          2:0] aln_main_idx_o,
    output wire [ LANES*32-1:0] aln_main_data_o,
    output wire [         11:0] aln_main_bx_o,
    output wire [          3:0] aln_main_epoch_o,
    output wire                 aln_main_degraded_o,
    // left-halo stream
    output wire                 aln_left_valid_o,
    output wire [          2:0] aln_left_idx_o,
    output wire [         31:0] aln_left_data_o,
    output wire [         11:0] aln_left_bx_o,
    output wire [          3:0] aln_left_epoch_o,
    output wire                 aln_left_degraded_o,
    // down-halo word
    output wire                 aln_down_valid_o,
    output wire [        543:0] aln_down_data_o,
    output wire [         11:0] aln_down_bx_o,
    output wire [          3:0] aln_down_epoch_o,
    output wire                 aln_down_degraded_o
);

  `include "epc_defs.vh"

  localparam integer NL = LANES;
  localparam integer SEL_W = EPC_LANE_IDX_W;
  localparam integer REMAP_W = NL * SEL_W;
  localparam integer ROW_W = EPC_BUF_W;
  localparam integer HALF_W = EPC_WORD_W;
  localparam integer MODE_W = 2;
  localparam integer ROW_SEL_W = EPC_BUF_ADDR_W - EPC_TAG_ADDR_W;
  localparam integer TAG_FIELDS_W = EPC_TAG_EPOCH_LSB + EPC_EPOCH_W;
  localparam integer TAG_PAD_W = EPC_TAG_W - TAG_FIELDS_W;

  // per physical lane check word
  localparam integer CHK_DEGR = 0;
  localparam integer CHK_TYPE_LSB = 1;
  localparam integer CHK_LANE_LSB = CHK_TYPE_LSB + EPC_HDR_TYPE_W;
  localparam integer CHK_OK = CHK_LANE_LSB + SEL_W;
  localparam integer CHK_W = CHK_OK + 1;

  // schedule offsets
  localparam integer MAIN_START_INT = EPC_MAIN_W1_OFS - 1;
  localparam integer LEFT_START_INT = EPC_LEFT_W1_OFS - 1;

  localparam [EPC_PHASE_W-1:0] OFS_LEFT_CHECK = EPC_OFS_LEFT_CHECK[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] OFS_DOWN_CHECK = EPC_OFS_DOWN_CHECK[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] OFS_MAIN_START = MAIN_START_INT[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] OFS_LEFT_START = LEFT_START_INT[EPC_PHASE_W-1:0];

  // logical lanes consumed by the down halo: tower columns and the right halo
  localparam integer DOWN_MASK_INT = (1 << EPC_LL_HALO_COL) | ((1 << EPC_COLS) - 1);
  localparam [NL-1:0] DOWN_MASK = DOWN_MASK_INT[NL-1:0];
  localparam integer LEFT_MASK_INT = 1 << EPC_LL_TOWER0;
  localparam [NL-1:0] LEFT_MASK = LEFT_MASK_INT[NL-1:0];

  localparam [EPC_WORD_IDX_W-1:0] IDX_FIRST = {EPC_WORD_IDX_W{1'b0}};
  localparam [EPC_WORD_IDX_W-1:0] IDX_LAST = {EPC_WORD_IDX_W{1'b1}};

  // used flag and frame type of a logical lane in a chip mode
  function automatic [EPC_HDR_TYPE_W:0] lane_expect;
    input integer logical;
    input [MODE_W-1:0] mode;
    begin
      lane_expect = {1'b0, EPC_FT_IDLE};
      if (mode == EPC_MODE_SEL) begin
        if (logical < EPC_NUM_SOURCES) lane_expect = {1'b1, EPC_FT_MAXIMA};
      end else if (logical < EPC_LL_HALO_ROW) begin
        lane_expect = {1'b1, EPC_FT_TOWER};
      end else if (logical == EPC_LL_HALO_ROW) begin
        lane_expect = {1'b1, EPC_FT_HALO_ROW};
      end else if (logical == EPC_LL_HALO_COL) begin
        lane_expect = {1'b1, EPC_FT_HALO_COL};
      end else if (mode == EPC_MODE_HCAL) begin
        if (logical >= EPC_LL_ECALMAX0 && logical < EPC_LL_ECALMAX0 + EPC_NUM_ECALMAX) begin
          lane_expect = {1'b1, EPC_FT_UNERASED};
        end
      end else if (logical >= EPC_LL_PSBP0 && logical < EPC_LL_PSBP0 + EPC_NUM_PSBP) begin
        lane_expect = {1'b1, EPC_FT_PSBP};
      end
    end
  endfunction

  // The offset reaches several hundred decode inputs, so each decode group
  // has a registered copy of its own, and the crossbar input select takes its
  // own copy of offset bit 0.
  wire [EPC_PHASE_W-1:0] aln_read_offset = bxt_offsets_i[EPC_ALN_OFS_READ*EPC_PHASE_W+:EPC_PHASE_W];
  wire [EPC_PHASE_W-1:0] aln_stream_offset =
      bxt_offsets_i[EPC_ALN_OFS_STREAM*EPC_PHASE_W+:EPC_PHASE_W];
  wire [EPC_PHASE_W-1:0] aln_check_offset =
      bxt_offsets_i[EPC_ALN_OFS_CHECK*EPC_PHASE_W+:EPC_PHASE_W];
  wire [EPC_PHASE_W-1:0] aln_left_offset = bxt_offsets_i[EPC_ALN_OFS_LEFT*EPC_PHASE_W+:EPC_PHASE_W];

  // --------------------------------------------------------------------------
  // Read schedule
  // --------------------------------------------------------------------------
  // Rows alternate main (even offsets) and left (odd offsets) from offset 0
  // to 7, and offset 8 reads the first row of the down point.
  wire aln_at_down_row = (aln_read_offset == OFS_DOWN_CHECK);
  wire aln_buf_re = (aln_read_offset <= OFS_DOWN_CHECK);
  wire [EPC_SEQ_W-1:0] aln_buf_seq = aln_at_down_row ? bxt_down_seq_i :
                                     aln_read_offset[0] ? bxt_left_seq_i : bxt_main_seq_i;
  wire [ROW_SEL_W-1:0] aln_buf_row = aln_at_down_row ? {ROW_SEL_W{1'b0}} : aln_read_offset[2:1];
  wire [EPC_BUF_ADDR_W-1:0] aln_buf_raddr = {aln_buf_seq, aln_buf_row};

  // The tag reads arrive decoded and registered by the timer, one strobe and
  // slot per group of lanes. Group 0 also serves the check of the slot read.
  wire aln_tag_re = bxt_tag_re_i[0];
  wire [EPC_TAG_ADDR_W-1:0] aln_tag_raddr = bxt_tag_raddr_i[0+:EPC_TAG_ADDR_W];

  // --------------------------------------------------------------------------
  // Write port registers
  // --------------------------------------------------------------------------
  // The receivers' write ports are registered here so that no register-file
  // write pin is driven from a partition input. The last row of a frame still
  // lands three cycles before the slot's valid bit rises. The spare tag bits
  // are always zero, so they are tied off instead.
  reg [NL-1:0] aln_buf_we_q;
  reg [NL*EPC_BUF_ADDR_W-1:0] aln_buf_waddr_q;
  reg [NL*ROW_W-1:0] aln_buf_wdata_q;
  reg [NL-1:0] aln_tag_we_q;
  reg [NL*EPC_TAG_ADDR_W-1:0] aln_tag_waddr_q;
  reg [NL*TAG_FIELDS_W-1:0] aln_tag_fields_q;
  wire [NL*TAG_FIELDS_W-1:0] aln_tag_fields;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [NL*EPC_TAG_W-1:0] aln_tag_wdata_in = rx_tag_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_tag_fields
      assign aln_tag_fields[lane*TAG_FIELDS_W+:TAG_FIELDS_W] =
          aln_tag_wdata_in[lane*EPC_TAG_W+:TAG_FIELDS_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_buf_we_q <= {NL{1'b0}};
      aln_tag_we_q <= {NL{1'b0}};
    end else begin
      aln_buf_we_q <= rx_buf_we_i;
      aln_tag_we_q <= rx_tag_we_i;
    end
  end

  always @(posedge clk) begin
    aln_buf_waddr_q  <= rx_buf_waddr_i;
    aln_buf_wdata_q  <= rx_buf_wdata_i;
    aln_tag_waddr_q  <= rx_tag_waddr_i;
    aln_tag_fields_q <= aln_tag_fields;
  end

  // Falling-edge stage in front of the register files
  // The register files' clock arrives up to about 150 ps after the flops'
  // clock and their write pins need 50 ps of hold, so address and data are
  // launched on the falling edge. They then hold for half a cycle and are
  // still written at the same rising edge.
  reg [NL*EPC_BUF_ADDR_W-1:0] aln_buf_waddr_fall;
  reg [NL*ROW_W-1:0] aln_buf_wdata_fall;
  reg [NL*EPC_TAG_ADDR_W-1:0] aln_tag_waddr_fall;
  reg [NL*TAG_FIELDS_W-1:0] aln_tag_fields_fall;

  always @(negedge clk) begin
    aln_buf_waddr_fall  <= aln_buf_waddr_q;
    aln_buf_wdata_fall  <= aln_buf_wdata_q;
    aln_tag_waddr_fall  <= aln_tag_waddr_q;
    aln_tag_fields_fall <= aln_tag_fields_q;
  end

  // --------------------------------------------------------------------------
  // Delay and tag RAMs
  // --------------------------------------------------------------------------
  wire [NL*ROW_W-1:0] aln_buf_rdata;
  // The sender's epoch is kept in the RAM but not checked, and the spare bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NL*EPC_TAG_W-1:0] aln_tag_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_ram
      localparam integer GROUP = (lane * EPC_TAG_COPIES) / NL;

      epc_ram_1r1w #(
          .DEPTH (EPC_BUF_DEPTH),
          .WIDTH (ROW_W),
          .ADDR_W(EPC_BUF_ADDR_W)
      ) u_buf_ram (
          .clk    (clk),
          .we_i   (aln_buf_we_q[lane]),
          .waddr_i(aln_buf_waddr_fall[lane*EPC_BUF_ADDR_W+:EPC_BUF_ADDR_W]),
          .wdata_i(aln_buf_wdata_fall[lane*ROW_W+:ROW_W]),
          .re_i   (aln_buf_re),
          .raddr_i(aln_buf_raddr),
          .rdata_o(aln_buf_rdata[lane*ROW_W+:ROW_W])
      );

      epc_ram_1r1w #(
          .DEPTH (EPC_TAG_DEPTH),
          .WIDTH (EPC_TAG_W),
          .ADDR_W(EPC_TAG_ADDR_W)
      ) u_tag_ram (
          .clk    (clk),
          .we_i   (aln_tag_we_q[lane]),
          .waddr_i(aln_tag_waddr_fall[lane*EPC_TAG_ADDR_W+:EPC_TAG_ADDR_W]),
          .wdata_i({{TAG_PAD_W{1'b0}}, aln_tag_fields_fall[lane*TAG_FIELDS_W+:TAG_FIELDS_W]}),
          .re_i   (bxt_tag_re_i[GROUP]),
          .raddr_i(bxt_tag_raddr_i[GROUP*EPC_TAG_ADDR_W+:EPC_TAG_ADDR_W]),
          .rdata_o(aln_tag_rdata[lane*EPC_TAG_W+:EPC_TAG_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Physical lane checks
  // --------------------------------------------------------------------------
  // One set of 24 checks serves the three points: main at offset 0, left at
  // offset 1 and down at offset 8, each in the cycle its tag arrives.
  reg aln_tag_re_q;
  reg [EPC_TAG_ADDR_W-1:0] aln_tag_raddr_q;
  reg [NL*CHK_W-1:0] aln_chk_q;
  wire [NL*CHK_W-1:0] aln_chk;

  wire [EPC_BX_W-1:0] aln_check_bx = (aln_check_offset == OFS_LEFT_CHECK) ? bxt_left_bx_i :
                                     (aln_check_offset == OFS_DOWN_CHECK) ? bxt_down_bx_i :
                                     bxt_main_bx_i;
  wire [EPC_SEQ_W-1:0] aln_check_seq = (aln_check_offset == OFS_LEFT_CHECK) ? bxt_left_seq_i :
                                       (aln_check_offset == OFS_DOWN_CHECK) ? bxt_down_seq_i :
                                       bxt_main_seq_i;

  // A BCR can restart the schedule between a tag read and its check, and the
  // main slot read in the cycle after a DELAY write still has the old ALIGN,
  // so a tag read from any other slot than the one checked never passes.
  wire aln_tag_fresh = aln_tag_re_q & (aln_tag_raddr_q == aln_check_seq);

  // The receivers clear their slots a cycle after a setup write that moves the
  // timeline, so the checks of the cycle after the write are failed here.
  wire aln_check_live = aln_tag_fresh & ~bxt_discard_i;

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_chk
      wire [EPC_SLOTS-1:0] slots = rx_slot_valid_i[lane*EPC_SLOTS+:EPC_SLOTS];
      wire [EPC_TAG_W-1:0] tag = aln_tag_rdata[lane*EPC_TAG_W+:EPC_TAG_W];
      wire                 bx_match = (tag[EPC_TAG_BX_LSB+:EPC_BX_W] == aln_check_bx);

      assign aln_chk[lane*CHK_W+:CHK_W] = {
        slots[aln_check_seq] & aln_check_live & bx_match,
        tag[EPC_TAG_LANE_LSB+:SEL_W],
        tag[EPC_TAG_TYPE_LSB+:EPC_HDR_TYPE_W],
        tag[EPC_TAG_DEGR_BIT]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_tag_re_q    <= 1'b0;
      aln_tag_raddr_q <= {EPC_TAG_ADDR_W{1'b0}};
      aln_chk_q       <= {NL * CHK_W{1'b0}};
    end else begin
      aln_tag_re_q    <= aln_tag_re;
      aln_tag_raddr_q <= aln_tag_raddr;
      aln_chk_q       <= aln_chk;
    end
  end

  // --------------------------------------------------------------------------
  // Bank of each use
  // --------------------------------------------------------------------------
  // offsets 1, 2 and 9, decoded by the BX timer a cycle ahead
  wire aln_at_main_select = bxt_select_i[0];
  wire aln_at_left_select = bxt_select_i[1];
  wire aln_at_down_select = bxt_select_i[2];

  wire aln_check_bank = aln_at_left_select ? cfg_left_epoch_i[0] :
                        aln_at_down_select ? cfg_down_epoch_i[0] : cfg_main_epoch_i[0];
  wire aln_data_bank = aln_at_down_select ? cfg_down_epoch_i[0] : cfg_main_epoch_i[0];
  wire aln_left_bank = cfg_left_epoch_i[0];

  wire [REMAP_W-1:0] aln_remap0 = cfg_remap_i[0+:REMAP_W];
  wire [REMAP_W-1:0] aln_remap1 = cfg_remap_i[REMAP_W+:REMAP_W];

  wire [MODE_W-1:0] aln_check_mode = aln_check_bank ? cfg_chip_mode_i[MODE_W+:MODE_W] :
                                                      cfg_chip_mode_i[0+:MODE_W];
  wire [NL-1:0] aln_check_enable = aln_check_bank ? cfg_lane_enable_i[NL+:NL] :
                                                    cfg_lane_enable_i[0+:NL];
  wire aln_check_sel_mode = (aln_check_mode == EPC_MODE_SEL);
  wire aln_check_failover = aln_check_bank ? cfg_failover_en_i[1] & cfg_spare_en_i[1] :
                                             cfg_failover_en_i[0] & cfg_spare_en_i[0];

  // spare lane of each use
  wire [SEL_W-1:0] aln_spare0 = cfg_spare_lane_i[0+:SEL_W];
  wire [SEL_W-1:0] aln_spare1 = cfg_spare_lane_i[SEL_W+:SEL_W];
  wire [SEL_W-1:0] aln_check_spare = aln_check_bank ? aln_spare1 : aln_spare0;
  wire [SEL_W-1:0] aln_data_spare = aln_data_bank ? aln_spare1 : aln_spare0;
  wire [SEL_W-1:0] aln_left_spare = aln_left_bank ? aln_spare1 : aln_spare0;

  // physical lane of every logical lane
  wire [REMAP_W-1:0] aln_check_select = aln_check_bank ? aln_remap1 : aln_remap0;
  wire [REMAP_W-1:0] aln_data_select = aln_data_bank ? aln_remap1 : aln_remap0;
  wire [SEL_W-1:0] aln_left_select = aln_left_bank ? aln_remap1[0+:SEL_W] : aln_remap0[0+:SEL_W];

  // --------------------------------------------------------------------------
  // Logical lane checks
  // --------------------------------------------------------------------------
  wire [NL*CHK_W-1:0] aln_check;
  wire [CHK_W-1:0] aln_spare_check;
  wire [NL-1:0] aln_live;
  wire [NL-1:0] aln_primary_pass;
  wire [NL-1:0] aln_spare_pass;
  wire [NL-1:0] aln_use_spare;
  wire [NL-1:0] aln_keep;
  wire [NL-1:0] aln_bad;

  epc_align_xbar #(
      .IN_LANES (NL),
      .OUT_LANES(NL),
      .WIDTH    (CHK_W),
      .SELECT_W (SEL_W)
  ) u_check_xbar (
      .data_i  (aln_chk_q),
      .select_i(aln_check_select),
      .data_o  (aln_check)
  );

  epc_align_xbar #(
      .IN_LANES (NL),
      .OUT_LANES(1),
      .WIDTH    (CHK_W),
      .SELECT_W (SEL_W)
  ) u_spare_check_xbar (
      .data_i  (aln_chk_q),
      .select_i(aln_check_spare),
      .data_o  (aln_spare_check)
  );

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      localparam [SEL_W-1:0] LANE_CODE = lane;

      wire [CHK_W-1:0] chk = aln_check[lane*CHK_W+:CHK_W];
      wire [EPC_HDR_TYPE_W:0] expected = lane_expect(lane, aln_check_mode);
      wire [EPC_HDR_TYPE_W-1:0] expected_type = expected[EPC_HDR_TYPE_W-1:0];
      wire primary_pass = chk[CHK_OK] & (chk[CHK_LANE_LSB+:SEL_W] == LANE_CODE) &
                          (chk[CHK_TYPE_LSB+:EPC_HDR_TYPE_W] == expected_type);
      wire spare_pass = aln_spare_check[CHK_OK] &
                        (aln_spare_check[CHK_LANE_LSB+:SEL_W] == LANE_CODE) &
                        (aln_spare_check[CHK_TYPE_LSB+:EPC_HDR_TYPE_W] == expected_type);
      wire use_spare = aln_use_spare[lane];
      wire pass = use_spare ? spare_pass : primary_pass;
      wire degraded = use_spare ? aln_spare_check[CHK_DEGR] : chk[CHK_DEGR];

      assign aln_live[lane] = expected[EPC_HDR_TYPE_W] & aln_check_enable[lane];
      assign aln_primary_pass[lane] = primary_pass;
      assign aln_spare_pass[lane] = spare_pass;
      assign aln_keep[lane] = aln_live[lane] & pass;
      assign aln_bad[lane] = aln_live[lane] & (~pass | degraded);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Spare failover
  // --------------------------------------------------------------------------
  // A point fails over only the lanes whose data it uses.
  wire [NL-1:0] aln_halo_lanes = aln_check_sel_mode ? {NL{1'b0}} :
                                 aln_at_left_select ? LEFT_MASK : DOWN_MASK;
  wire [NL-1:0] aln_point_lanes = aln_at_main_select ? {NL{1'b1}} : aln_halo_lanes;

  // logical lanes whose primary or spare differs between the banks
  wire [NL-1:0] aln_moved;
  wire aln_spare_moved = (aln_spare0 != aln_spare1);

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_moved
      assign aln_moved[lane] = aln_spare_moved |
                               (aln_remap0[lane*SEL_W+:SEL_W] != aln_remap1[lane*SEL_W+:SEL_W]);
    end
  endgenerate

  epc_align_failover #(
      .LANES(NL)
  ) u_failover (
      .clk                 (clk),
      .rst_n               (rst_n),
      .aln_main_eval_i     (aln_at_main_select),
      .aln_left_eval_i     (aln_at_left_select),
      .aln_down_eval_i     (aln_at_down_select),
      .aln_check_offset_i  (aln_check_offset),
      .aln_enable_i        (aln_check_failover),
      .aln_bank_i          (aln_check_bank),
      .aln_moved_i         (aln_moved),
      .aln_live_i          (aln_live & aln_point_lanes),
      .aln_primary_pass_i  (aln_primary_pass),
      .aln_spare_pass_i    (aln_spare_pass),
      .aln_primary_lane_i  (aln_check_select),
      .cfg_failover_clear_i(cfg_failover_clear_i),
      .cfg_cnt_clear_i     (cfg_cnt_clear_i),
      .aln_use_spare_o     (aln_use_spare),
      .aln_cnt_failover_o  (aln_cnt_failover_o)
  );

  wire aln_main_bad = |aln_bad;
  wire aln_left_bad = (|(aln_bad & LEFT_MASK)) & ~aln_check_sel_mode;
  wire aln_down_bad = (|(aln_bad & DOWN_MASK)) & ~aln_check_sel_mode;

  // --------------------------------------------------------------------------
  // Main and down data crossbar
  // --------------------------------------------------------------------------
  // Main rows arrive at odd offsets. Their low words cross at once and their
  // high words a cycle later, and the down row crosses at offset 9.
  reg [NL*HALF_W-1:0] aln_main_high_q;
  reg [NL*HALF_W-1:0] aln_xbar_q;
  reg [NL*HALF_W-1:0] aln_main_data_q;
  reg [NL-1:0] aln_main_keep_q;
  reg [NL-1:0] aln_main_use_q;
  wire [NL*HALF_W-1:0] aln_buf_high;
  wire [NL*HALF_W-1:0] aln_xbar_in;
  wire [NL*HALF_W-1:0] aln_xbar_out;
  wire [HALF_W-1:0] aln_xbar_spare;
  wire [NL*HALF_W-1:0] aln_xbar_kept;
  wire aln_xbar_select = aln_at_main_select | aln_at_down_select;
  wire [NL-1:0] aln_xbar_keep = aln_xbar_select ? aln_keep : aln_main_keep_q;
  wire [NL-1:0] aln_xbar_use = aln_xbar_select ? aln_use_spare : aln_main_use_q;

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_half
      wire [HALF_W-1:0] low = aln_buf_rdata[lane*ROW_W+:HALF_W];
      assign aln_buf_high[lane*HALF_W+:HALF_W] = aln_buf_rdata[lane*ROW_W+HALF_W+:HALF_W];
      assign aln_xbar_in[lane*HALF_W+:HALF_W] =
          bxt_odd_i ? low : aln_main_high_q[lane*HALF_W+:HALF_W];
      wire [HALF_W-1:0] word = aln_xbar_use[lane] ? aln_xbar_spare :
                                                    aln_xbar_out[lane*HALF_W+:HALF_W];
      assign aln_xbar_kept[lane*HALF_W+:HALF_W] = word & {HALF_W{aln_xbar_keep[lane]}};
    end
  endgenerate

  epc_align_xbar #(
      .IN_LANES (NL),
      .OUT_LANES(NL),
      .WIDTH    (HALF_W),
      .SELECT_W (SEL_W)
  ) u_data_xbar (
      .data_i  (aln_xbar_in),
      .select_i(aln_data_select),
      .data_o  (aln_xbar_out)
  );

  // The spare word is taken beside the crossbar, so the failover choice only
  // drives a two-way select after it.
  epc_align_xbar #(
      .IN_LANES (NL),
      .OUT_LANES(1),
      .WIDTH    (HALF_W),
      .SELECT_W (SEL_W)
  ) u_spare_data_xbar (
      .data_i  (aln_xbar_in),
      .select_i(aln_data_spare),
      .data_o  (aln_xbar_spare)
  );

  always @(posedge clk) begin
    aln_main_high_q <= aln_buf_high;
    aln_xbar_q      <= aln_xbar_kept;
    aln_main_data_q <= aln_xbar_q;
  end

  // --------------------------------------------------------------------------
  // Left-halo lane
  // --------------------------------------------------------------------------
  // Left rows arrive at offsets 2, 4, 6 and 8 and leave a word per cycle.
  reg [ROW_W-1:0] aln_left_row_q;
  reg [HALF_W-1:0] aln_left_data_q;
  reg aln_left_keep_q;
  reg aln_left_use_q;
  wire [ROW_W-1:0] aln_left_primary;
  wire [ROW_W-1:0] aln_left_spare_row;
  wire aln_left_load = ~aln_left_offset[0] & (aln_left_offset != {EPC_PHASE_W{1'b0}}) &
                       (aln_left_offset <= OFS_DOWN_CHECK);
  wire aln_left_keep = aln_at_left_select ? aln_keep[EPC_LL_TOWER0] : aln_left_keep_q;
  wire aln_left_use = aln_at_left_select ? aln_use_spare[EPC_LL_TOWER0] : aln_left_use_q;
  wire [ROW_W-1:0] aln_left_row = aln_left_use ? aln_left_spare_row : aln_left_primary;

  epc_align_xbar #(
      .IN_LANES (NL),
      .OUT_LANES(1),
      .WIDTH    (ROW_W),
      .SELECT_W (SEL_W)
  ) u_left_xbar (
      .data_i  (aln_buf_rdata),
      .select_i(aln_left_select),
      .data_o  (aln_left_primary)
  );

  epc_align_xbar #(
      .IN_LANES (NL),
      .OUT_LANES(1),
      .WIDTH    (ROW_W),
      .SELECT_W (SEL_W)
  ) u_left_spare_xbar (
      .data_i  (aln_buf_rdata),
      .select_i(aln_left_spare),
      .data_o  (aln_left_spare_row)
  );

  always @(posedge clk) begin
    if (aln_left_load) begin
      aln_left_row_q <= aln_left_row & {ROW_W{aln_left_keep}};
    end
    aln_left_data_q <= aln_left_offset[0] ? aln_left_row_q[0+:HALF_W] :
                                            aln_left_row_q[HALF_W+:HALF_W];
  end

  // --------------------------------------------------------------------------
  // Stream control
  // --------------------------------------------------------------------------
  reg                      aln_main_valid_q;
  reg [EPC_WORD_IDX_W-1:0] aln_main_idx_q;
  reg [      EPC_BX_W-1:0] aln_main_bx_q;
  reg [   EPC_EPOCH_W-1:0] aln_main_epoch_q;
  reg                      aln_main_degraded_q;
  reg                      aln_left_valid_q;
  reg [EPC_WORD_IDX_W-1:0] aln_left_idx_q;
  reg [      EPC_BX_W-1:0] aln_left_bx_q;
  reg [   EPC_EPOCH_W-1:0] aln_left_epoch_q;
  reg                      aln_left_degraded_q;
  reg                      aln_down_valid_q;
  reg [      EPC_BX_W-1:0] aln_down_bx_q;
  reg [   EPC_EPOCH_W-1:0] aln_down_epoch_q;
  reg                      aln_down_degraded_q;

  // point results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_main_keep_q     <= {NL{1'b0}};
      aln_main_use_q      <= {NL{1'b0}};
      aln_main_bx_q       <= {EPC_BX_W{1'b0}};
      aln_main_epoch_q    <= {EPC_EPOCH_W{1'b0}};
      aln_main_degraded_q <= 1'b0;
      aln_left_keep_q     <= 1'b0;
      aln_left_use_q      <= 1'b0;
      aln_left_bx_q       <= {EPC_BX_W{1'b0}};
      aln_left_epoch_q    <= {EPC_EPOCH_W{1'b0}};
      aln_left_degraded_q <= 1'b0;
      aln_down_bx_q       <= {EPC_BX_W{1'b0}};
      aln_down_epoch_q    <= {EPC_EPOCH_W{1'b0}};
      aln_down_degraded_q <= 1'b0;
    end else begin
      if (aln_at_main_select) begin
        aln_main_keep_q     <= aln_keep;
        aln_main_use_q      <= aln_use_spare;
        aln_main_bx_q       <= bxt_main_bx_i;
        aln_main_epoch_q    <= cfg_main_epoch_i;
        aln_main_degraded_q <= bxt_disturbed_i | aln_main_bad;
      end
      if (aln_at_left_select) begin
        aln_left_keep_q     <= aln_keep[EPC_LL_TOWER0];
        aln_left_use_q      <= aln_use_spare[EPC_LL_TOWER0];
        aln_left_bx_q       <= bxt_left_bx_i;
        aln_left_epoch_q    <= cfg_left_epoch_i;
        aln_left_degraded_q <= bxt_disturbed_i | aln_left_bad;
      end
      if (aln_at_down_select) begin
        aln_down_bx_q       <= bxt_down_bx_i;
        aln_down_epoch_q    <= cfg_down_epoch_i;
        aln_down_degraded_q <= bxt_disturbed_i | aln_down_bad;
      end
    end
  end

  // Each stream runs eight words from its start offset. A schedule restarted
  // by a BCR cuts the running stream short instead of skipping word indices.
  // A stream still running at its point's next evaluation is cut there as
  // well, because its BX, epoch and degraded outputs change after that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_main_valid_q <= 1'b0;
      aln_main_idx_q   <= IDX_FIRST;
      aln_left_valid_q <= 1'b0;
      aln_left_idx_q   <= IDX_FIRST;
      aln_down_valid_q <= 1'b0;
    end else begin
      if (aln_stream_offset == OFS_MAIN_START) begin
        aln_main_valid_q <= 1'b1;
        aln_main_idx_q   <= IDX_FIRST;
      end else if (aln_at_main_select) begin
        aln_main_valid_q <= 1'b0;
      end else if (aln_main_valid_q) begin
        aln_main_valid_q <= (aln_main_idx_q != IDX_LAST);
        aln_main_idx_q   <= aln_main_idx_q + 1'b1;
      end

      if (aln_stream_offset == OFS_LEFT_START) begin
        aln_left_valid_q <= 1'b1;
        aln_left_idx_q   <= IDX_FIRST;
      end else if (aln_at_left_select) begin
        aln_left_valid_q <= 1'b0;
      end else if (aln_left_valid_q) begin
        aln_left_valid_q <= (aln_left_idx_q != IDX_LAST);
        aln_left_idx_q   <= aln_left_idx_q + 1'b1;
      end

      aln_down_valid_q <= aln_at_down_select;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign aln_main_valid_o = aln_main_valid_q;
  assign aln_main_idx_o = aln_main_idx_q;
  assign aln_main_data_o = aln_main_data_q;
  assign aln_main_bx_o = aln_main_bx_q;
  assign aln_main_epoch_o = aln_main_epoch_q;
  assign aln_main_degraded_o = aln_main_degraded_q;

  assign aln_left_valid_o = aln_left_valid_q;
  assign aln_left_idx_o = aln_left_idx_q;
  assign aln_left_data_o = aln_left_data_q;
  assign aln_left_bx_o = aln_left_bx_q;
  assign aln_left_epoch_o = aln_left_epoch_q;
  assign aln_left_degraded_o = aln_left_degraded_q;

  // The down word is read straight from the crossbar register at offset 10.
  // Lanes that do not exist at a reduced size read zero.
  assign aln_down_valid_o = aln_down_valid_q;

  genvar column;
  generate
    for (column = 0; column < EPC_HALO_COLS; column = column + 1) begin : g_down
      localparam integer SOURCE = (column < EPC_COLS) ? column : EPC_LL_HALO_COL;

      if (SOURCE < NL) begin : g_lane
        assign aln_down_data_o[column*HALF_W+:HALF_W] = aln_xbar_q[SOURCE*HALF_W+:HALF_W];
      end else begin : g_absent
        assign aln_down_data_o[column*HALF_W+:HALF_W] = {HALF_W{1'b0}};
      end
    end
  endgenerate
  assign aln_down_bx_o = aln_down_bx_q;
  assign aln_down_epoch_o = aln_down_epoch_q;
  assign aln_down_degraded_o = aln_down_degraded_q;

endmodule
