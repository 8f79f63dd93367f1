// ============================================================================
// epc_spy.v : spy capture, playback and staging access
// ============================================================================

module epc_spy (
    input  wire         clk,
    input  wire         rst_n,
    // pins
    input  wire [767:0] phy_data_i,
    input  wire [127:0] out_data_i,
    // local timeline
    input  wire [ 11:0] bxt_bx_i,
    input  wire [  3:0] bxt_phase_i,
    input  wire [ 11:0] cfg_orbit_len_i,
    input  wire [383:0] cfg_lane_latency_i,
    // register window
    input  wire         spy_req_i,
    input  wire         spy_write_i,
    input  wire [ 13:0] spy_addr_i,
    input  wire [ 31:0] spy_wdata_i,
    input  wire [  3:0] spy_strb_i,
    output wire         spy_ready_o,
    output reg  [ 31:0] spy_rdata_o,
    output reg          spy_err_o,
    // monitor registers
    output reg  [  7:0] mon_threshold_o,
    output reg          mon_snapshot_o,
    output reg          mon_clear_o,
    input  wire [255:0] mon_count_i,
    // played words, one cycle behind the pins
    output wire [ 23:0] spy_play_sel_o,
    output wire [ 23:0] spy_play_valid_o,
    output wire [767:0] spy_play_data_o
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  // verilog_format: off
  localparam integer NL         = EPC_NUM_LANES;
  localparam integer WW         = EPC_WORD_W;
  localparam integer ROW_W      = 8;
  localparam integer IN_RAMS    = 3;
  localparam integer RAMS       = 4;
  localparam integer IN_W       = 8 * WW;
  localparam integer OUT_W      = EPC_NUM_OUT_LANES * WW;
  localparam integer WORD_ADR_W = EPC_APB_ADDR_W - 2;

  localparam [WORD_ADR_W-1:0] W_CTRL       = EPC_REG_SPY_CTRL[15:2];
  localparam [WORD_ADR_W-1:0] W_TRIGGER_BX = EPC_REG_SPY_TRIGGER_BX[15:2];
  localparam [WORD_ADR_W-1:0] W_POST       = EPC_REG_SPY_POST[15:2];
  localparam [WORD_ADR_W-1:0] W_INJECT     = EPC_REG_SPY_INJECT[15:2];
  localparam [WORD_ADR_W-1:0] W_ADDR       = EPC_REG_SPY_ADDR[15:2];
  localparam [WORD_ADR_W-1:0] W_STATUS     = EPC_REG_SPY_STATUS[15:2];
  localparam [WORD_ADR_W-1:0] W_CRC_KEEP   = EPC_REG_SPY_CRC_KEEP[15:2];
  localparam [WORD_ADR_W-1:0] W_GAP        = EPC_REG_SPY_GAP[15:2];
  localparam [WORD_ADR_W-1:0] W_DATA0      = EPC_REG_SPY_DATA0[15:2];
  localparam [WORD_ADR_W-1:0] W_MON_CTRL   = EPC_REG_MON_CTRL[15:2];
  localparam [WORD_ADR_W-1:0] W_THRESHOLD  = EPC_REG_MON_THRESHOLD[15:2];
  localparam [WORD_ADR_W-1:0] W_COUNT0     = EPC_REG_MON_COUNT0[15:2];

  localparam integer          PLAY_LAST_INT  = EPC_SPY_PLAY_ROWS - 1;
  localparam [ROW_W-1:0]      PLAY_LAST      = PLAY_LAST_INT[ROW_W-1:0];
  localparam integer          FRAME_LAST_INT = EPC_FRAME_WORDS - 1;
  localparam [EPC_PHASE_W-1:0] WORD_LAST     = FRAME_LAST_INT[EPC_PHASE_W-1:0];
  // Row 0 is read in the cycle before the phase-0 cycle it replaces.
  localparam [EPC_PHASE_W-1:0] PLAY_START_PHASE = 4'd9;
  localparam [1:0]            RAM_OUT        = EPC_SPY_RAM_OUTPUT[1:0];
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Register state
  // --------------------------------------------------------------------------
  reg spy_capture_q;
  reg spy_triggered_q;
  reg spy_wrapped_q;
  reg spy_playing_q;
  reg [11:0] spy_trigger_bx_q;
  reg [7:0] spy_post_q;
  reg [NL-1:0] spy_inject_q;
  reg [NL-1:0] spy_crc_keep_q;
  reg [ROW_W-1:0] spy_gap_first_q;
  reg [ROW_W-1:0] spy_gap_last_q;
  reg [EPC_LANE_IDX_W-1:0] spy_gap_lane_q;
  reg spy_gap_enable_q;
  reg [ROW_W-1:0] spy_addr_row_q;
  reg [1:0] spy_addr_ram_q;
  reg [ROW_W-1:0] spy_end_q;
  reg [255:0] spy_stage_q;

  wire spy_busy = spy_capture_q | spy_playing_q;

  // --------------------------------------------------------------------------
  // Window decode
  // --------------------------------------------------------------------------
  wire [31:0] spy_mask = {
    {8{spy_strb_i[3]}}, {8{spy_strb_i[2]}}, {8{spy_strb_i[1]}}, {8{spy_strb_i[0]}}
  };
  wire [31:0] spy_bits = spy_wdata_i & spy_mask;

  wire spy_at_ctrl = spy_addr_i == W_CTRL;
  wire spy_at_addr = spy_addr_i == W_ADDR;
  wire spy_at_data = (spy_addr_i >= W_DATA0) && (spy_addr_i < W_DATA0 + 14'd8);
  wire [2:0] spy_data_word = spy_addr_i[2:0];
  wire spy_at_count = (spy_addr_i >= W_COUNT0) && (spy_addr_i < W_COUNT0 + 14'd8);

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // strobes merge into the register as it reads
  wire [31:0] spy_merged = merge(spy_rdata_o, spy_wdata_i, spy_mask);
  wire [31:0] spy_ctrl_now = {30'd0, spy_playing_q, spy_capture_q};
  wire spy_new_capture = spy_merged[EPC_SPY_CTRL_CAPTURE_SHIFT];
  wire spy_new_playback = spy_merged[EPC_SPY_CTRL_PLAYBACK_SHIFT];

  // refusals
  reg spy_refuse;
  always @(*) begin
    spy_refuse = 1'b0;
    if (spy_write_i && spy_at_ctrl) begin
      spy_refuse = (spy_new_capture & spy_new_playback) | (spy_new_capture & spy_playing_q) |
                   (spy_new_playback & spy_capture_q);
    end
    if (spy_write_i && (spy_at_addr || spy_at_data)) begin
      spy_refuse = spy_busy;
    end
  end

  wire spy_wr = spy_req_i & spy_write_i & ~spy_refuse;
  wire spy_wr_ctrl = spy_wr & spy_at_ctrl;
  wire spy_capture_start = spy_wr_ctrl & spy_new_capture & ~spy_capture_q;
  wire spy_capture_stop_sw = spy_wr_ctrl & ~spy_new_capture & spy_capture_q;
  wire spy_play_start = spy_wr_ctrl & spy_new_playback & ~spy_playing_q;
  wire spy_play_stop = spy_wr_ctrl & ~spy_new_playback & spy_playing_q;
  wire spy_load_row = spy_wr & spy_at_addr;
  wire spy_store_row = spy_wr & spy_at_data & (spy_data_word == 3'd7);

  assign spy_ready_o = spy_req_i;

  // Monitor strobes leave from flops, so the window decode has a whole cycle
  // and the monitor acts in the cycle after the write.
  wire spy_wr_mon_ctrl = spy_wr & (spy_addr_i == W_MON_CTRL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_snapshot_o <= 1'b0;
      mon_clear_o    <= 1'b0;
    end else begin
      mon_snapshot_o <= spy_wr_mon_ctrl & spy_bits[EPC_MON_CTRL_SNAPSHOT_SHIFT];
      mon_clear_o    <= spy_wr_mon_ctrl & spy_bits[EPC_MON_CTRL_CLEAR_SHIFT];
    end
  end

  // --------------------------------------------------------------------------
  // Capture control
  // --------------------------------------------------------------------------
  reg [ROW_W-1:0] spy_cap_row_q;
  reg spy_trig_seen_q;
  reg [7:0] spy_post_left_q;

  wire spy_trig_hit = spy_capture_q & ~spy_trig_seen_q & (bxt_bx_i == spy_trigger_bx_q);
  wire spy_cap_last = spy_trig_hit ? (spy_post_q == 8'd0) :
                      (spy_capture_q & spy_trig_seen_q & (spy_post_left_q == 8'd0));

  // read data of the RAMs, one cycle after the read
  wire [IN_W-1:0] spy_ram_rdata[0:RAMS-1];

  // staging RAM accesses, one cycle after the register write
  reg spy_load_s1;
  reg spy_store_s1;
  reg spy_load_s2;
  reg [1:0] spy_load_ram_s2;
  reg spy_load_valid_s2;

  // rows written since reset
  wire [EPC_SPY_ROWS-1:0] spy_row_written[0:RAMS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_capture_q    <= 1'b0;
      spy_triggered_q  <= 1'b0;
      spy_wrapped_q    <= 1'b0;
      spy_playing_q    <= 1'b0;
      spy_trigger_bx_q <= 12'd0;
      spy_post_q       <= 8'd0;
      spy_inject_q     <= {NL{1'b0}};
      spy_crc_keep_q   <= {NL{1'b0}};
      spy_gap_first_q  <= {ROW_W{1'b0}};
      spy_gap_last_q   <= {ROW_W{1'b0}};
      spy_gap_lane_q   <= {EPC_LANE_IDX_W{1'b0}};
      spy_gap_enable_q <= 1'b0;
      spy_addr_row_q   <= {ROW_W{1'b0}};
      spy_addr_ram_q   <= 2'd0;
      spy_end_q        <= {ROW_W{1'b0}};
      spy_cap_row_q    <= {ROW_W{1'b0}};
      spy_trig_seen_q  <= 1'b0;
      spy_post_left_q  <= 8'd0;
      mon_threshold_o  <= 8'd0;
      spy_load_s1      <= 1'b0;
      spy_store_s1     <= 1'b0;
    end else begin
      spy_load_s1  <= spy_load_row;
      spy_store_s1 <= spy_store_row;

      // plain registers
      if (spy_wr && spy_addr_i == W_TRIGGER_BX) begin
        spy_trigger_bx_q <= spy_merged[11:0];
      end
      if (spy_wr && spy_addr_i == W_POST) begin
        spy_post_q <= spy_merged[7:0];
      end
      if (spy_wr && spy_addr_i == W_INJECT) begin
        spy_inject_q <= spy_merged[NL-1:0];
      end
      if (spy_wr && spy_addr_i == W_CRC_KEEP) begin
        spy_crc_keep_q <= spy_merged[NL-1:0];
      end
      if (spy_wr && spy_addr_i == W_GAP) begin
        spy_gap_first_q  <= spy_merged[EPC_SPY_GAP_FIRST_SHIFT+:ROW_W];
        spy_gap_last_q   <= spy_merged[EPC_SPY_GAP_LAST_SHIFT+:ROW_W];
        spy_gap_lane_q   <= spy_merged[EPC_SPY_GAP_LANE_SHIFT+:EPC_LANE_IDX_W];
        spy_gap_enable_q <= spy_merged[EPC_SPY_GAP_ENABLE_SHIFT];
      end
      if (spy_load_row) begin
        spy_addr_row_q <= spy_merged[EPC_SPY_ADDR_ROW_SHIFT+:ROW_W];
        spy_addr_ram_q <= spy_merged[EPC_SPY_ADDR_RAM_SHIFT+:2];
      end
      if (spy_wr && spy_addr_i == W_THRESHOLD) begin
        mon_threshold_o <= spy_merged[7:0];
      end

      // capture ring
      if (spy_capture_q) begin
        spy_cap_row_q <= spy_cap_row_q + 1'b1;
        spy_end_q     <= spy_cap_row_q;
        if (spy_cap_row_q == {ROW_W{1'b1}} && !spy_cap_last && !spy_capture_stop_sw) begin
          spy_wrapped_q <= 1'b1;
        end
        if (spy_trig_hit) begin
          spy_trig_seen_q <= 1'b1;
          spy_post_left_q <= spy_post_q - 1'b1;
        end else if (spy_trig_seen_q) begin
          spy_post_left_q <= spy_post_left_q - 1'b1;
        end
        if (spy_cap_last) begin
          spy_capture_q   <= 1'b0;
          spy_triggered_q <= 1'b1;
        end
      end

      if (spy_capture_stop_sw) begin
        spy_capture_q <= 1'b0;
      end

      if (spy_capture_start) begin
        spy_capture_q   <= 1'b1;
        spy_triggered_q <= 1'b0;
        spy_wrapped_q   <= 1'b0;
        spy_trig_seen_q <= 1'b0;
        spy_cap_row_q   <= {ROW_W{1'b0}};
      end

      if (spy_play_start) begin
        spy_playing_q <= 1'b1;
      end
      if (spy_play_stop) begin
        spy_playing_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Capture pipeline
  // --------------------------------------------------------------------------
  reg                    spy_cap_we_s1;
  reg [       ROW_W-1:0] spy_cap_row_s1;
  reg [IN_W*IN_RAMS-1:0] spy_cap_in_s1;
  reg [       OUT_W-1:0] spy_cap_out_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_cap_we_s1 <= 1'b0;
    end else begin
      spy_cap_we_s1 <= spy_capture_q;
    end
  end

  always @(posedge clk) begin
    spy_cap_row_s1 <= spy_cap_row_q;
    spy_cap_in_s1  <= phy_data_i;
    spy_cap_out_s1 <= out_data_i;
  end

  // --------------------------------------------------------------------------
  // Playback rows
  // --------------------------------------------------------------------------
  reg spy_play_run_q;
  reg spy_play_armed_q;
  reg [ROW_W-1:0] spy_play_row_q;
  reg [EPC_PHASE_W-1:0] spy_play_word_q;

  // The first read waits a cycle after PLAYBACK is set, so row 0 still
  // replaces the pins no sooner than three cycles after the write.
  wire spy_play_begin = spy_playing_q & spy_play_armed_q & ~spy_play_run_q &
                        (bxt_phase_i == PLAY_START_PHASE);
  wire spy_play_read = spy_playing_q & (spy_play_run_q | spy_play_begin);
  wire [ROW_W-1:0] spy_play_addr = spy_play_run_q ? spy_play_row_q : {ROW_W{1'b0}};
  wire [EPC_PHASE_W-1:0] spy_play_word = spy_play_run_q ? spy_play_word_q : {EPC_PHASE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_play_armed_q <= 1'b0;
    end else begin
      spy_play_armed_q <= spy_playing_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_play_run_q  <= 1'b0;
      spy_play_row_q  <= {ROW_W{1'b0}};
      spy_play_word_q <= {EPC_PHASE_W{1'b0}};
    end else if (!spy_playing_q) begin
      spy_play_run_q  <= 1'b0;
      spy_play_row_q  <= {ROW_W{1'b0}};
      spy_play_word_q <= {EPC_PHASE_W{1'b0}};
    end else if (spy_play_read) begin
      spy_play_run_q  <= 1'b1;
      spy_play_row_q  <= (spy_play_addr == PLAY_LAST) ? {ROW_W{1'b0}} : spy_play_addr + 1'b1;
      spy_play_word_q <= (spy_play_word == WORD_LAST) ? {EPC_PHASE_W{1'b0}} : spy_play_word + 1'b1;
    end
  end

  // gap rows of the chosen lane
  wire spy_gap_row = spy_gap_enable_q & (spy_play_addr >= spy_gap_first_q) &
                     (spy_play_addr <= spy_gap_last_q);
  wire [NL-1:0] spy_gap_lanes = {{(NL - 1) {1'b0}}, spy_gap_row} << spy_gap_lane_q;

  reg spy_play_s1;
  reg spy_play_header_s1;
  reg spy_play_crc_s1;
  reg [2:0] spy_play_valid_s1;
  reg [NL-1:0] spy_play_gap_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_play_s1        <= 1'b0;
      spy_play_header_s1 <= 1'b0;
      spy_play_crc_s1    <= 1'b0;
      spy_play_valid_s1  <= 3'd0;
      spy_play_gap_s1    <= {NL{1'b0}};
    end else begin
      spy_play_s1 <= spy_play_read;
      spy_play_header_s1 <= spy_play_word == {EPC_PHASE_W{1'b0}};
      spy_play_crc_s1 <= spy_play_word == WORD_LAST;
      spy_play_valid_s1 <= {
        spy_row_written[2][spy_play_addr],
        spy_row_written[1][spy_play_addr],
        spy_row_written[0][spy_play_addr]
      };
      spy_play_gap_s1 <= spy_gap_lanes;
    end
  end

  wire [IN_W*IN_RAMS-1:0] spy_play_rows = {
    spy_ram_rdata[2] & {IN_W{spy_play_valid_s1[2]}},
    spy_ram_rdata[1] & {IN_W{spy_play_valid_s1[1]}},
    spy_ram_rdata[0] & {IN_W{spy_play_valid_s1[0]}}
  };

  epc_spy_play u_play (
      .clk               (clk),
      .rst_n             (rst_n),
      .spy_row_valid_i   (spy_play_s1 & spy_playing_q),
      .spy_row_header_i  (spy_play_header_s1),
      .spy_row_crc_i     (spy_play_crc_s1),
      .spy_row_data_i    (spy_play_rows),
      .spy_row_gap_i     (spy_play_gap_s1),
      .spy_inject_i      (spy_inject_q),
      .spy_crc_keep_i    (spy_crc_keep_q),
      .bxt_bx_i          (bxt_bx_i),
      .bxt_phase_i       (bxt_phase_i),
      .cfg_orbit_len_i   (cfg_orbit_len_i),
      .cfg_lane_latency_i(cfg_lane_latency_i),
      .spy_play_sel_o    (spy_play_sel_o),
      .spy_play_valid_o  (spy_play_valid_o),
      .spy_play_data_o   (spy_play_data_o)
  );

  // --------------------------------------------------------------------------
  // RAM ports
  // --------------------------------------------------------------------------
  wire [ RAMS-1:0] spy_ram_ce;
  wire [ RAMS-1:0] spy_ram_we;
  wire [ROW_W-1:0] spy_ram_addr [0:RAMS-1];
  wire [ IN_W-1:0] spy_ram_wdata[0:RAMS-1];

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_port
      localparam [1:0] RAM_ID = ram;
      wire staging = (spy_load_s1 | spy_store_s1) & (spy_addr_ram_q == RAM_ID);
      wire play = spy_play_read & (ram < IN_RAMS);

      assign spy_ram_ce[ram] = spy_cap_we_s1 | play | staging;
      assign spy_ram_we[ram] = spy_cap_we_s1 | (staging & spy_store_s1);
      assign spy_ram_addr[ram] = spy_cap_we_s1 ? spy_cap_row_s1 :
                                 play ? spy_play_addr : spy_addr_row_q;
      if (ram < IN_RAMS) begin : g_in
        assign spy_ram_wdata[ram] = spy_cap_we_s1 ? spy_cap_in_s1[ram*IN_W+:IN_W] : spy_stage_q;
      end else begin : g_out
        assign spy_ram_wdata[ram] = spy_cap_we_s1 ? {{(IN_W - OUT_W) {1'b0}}, spy_cap_out_s1} :
                                                    {{(IN_W - OUT_W) {1'b0}}, spy_stage_q[OUT_W-1:0]};
      end

      reg [EPC_SPY_ROWS-1:0] valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= {EPC_SPY_ROWS{1'b0}};
        end else if (spy_ram_we[ram]) begin
          valid_q[spy_ram_addr[ram]] <= 1'b1;
        end
      end

      assign spy_row_written[ram] = valid_q;
    end
  endgenerate

  generate
    for (ram = 0; ram < IN_RAMS; ram = ram + 1) begin : g_in_ram
      epc_ram_1rw #(
          .DEPTH (EPC_SPY_ROWS),
          .WIDTH (IN_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk    (clk),
          .ce_i   (spy_ram_ce[ram]),
          .we_i   (spy_ram_we[ram]),
          .addr_i (spy_ram_addr[ram]),
          .wdata_i(spy_ram_wdata[ram]),
          .rdata_o(spy_ram_rdata[ram])
      );
    end
  endgenerate

  wire [OUT_W-1:0] spy_out_rdata;

  epc_ram_1rw #(
      .DEPTH (EPC_SPY_ROWS),
      .WIDTH (OUT_W),
      .ADDR_W(ROW_W)
  ) u_out_ram (
      .clk    (clk),
      .ce_i   (spy_ram_ce[RAM_OUT]),
      .we_i   (spy_ram_we[RAM_OUT]),
      .addr_i (spy_ram_addr[RAM_OUT]),
      .wdata_i(spy_ram_wdata[RAM_OUT][OUT_W-1:0]),
      .rdata_o(spy_out_rdata)
  );

  assign spy_ram_rdata[RAM_OUT] = {{(IN_W - OUT_W) {1'b0}}, spy_out_rdata};

  // --------------------------------------------------------------------------
  // Staging register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_load_s2       <= 1'b0;
      spy_load_ram_s2   <= 2'd0;
      spy_load_valid_s2 <= 1'b0;
    end else begin
      spy_load_s2       <= spy_load_s1;
      spy_load_ram_s2   <= spy_addr_ram_q;
      spy_load_valid_s2 <= spy_row_written[spy_addr_ram_q][spy_addr_row_q];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_stage_q <= 256'd0;
    end else if (spy_load_s2) begin
      spy_stage_q <= spy_load_valid_s2 ? spy_ram_rdata[spy_load_ram_s2] : 256'd0;
    end else if (spy_wr && spy_at_data) begin
      spy_stage_q[spy_data_word*WW+:WW] <= spy_merged;
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] spy_start = spy_wrapped_q ? spy_end_q + 1'b1 : {ROW_W{1'b0}};

  always @(*) begin
    spy_rdata_o = 32'd0;
    spy_err_o   = spy_refuse;
    case (spy_addr_i)
      W_CTRL:       spy_rdata_o = spy_ctrl_now;
      W_TRIGGER_BX: spy_rdata_o = {20'd0, spy_trigger_bx_q};
      W_POST:       spy_rdata_o = {24'd0, spy_post_q};
      W_INJECT:     spy_rdata_o = {8'd0, spy_inject_q};
      W_CRC_KEEP:   spy_rdata_o = {8'd0, spy_crc_keep_q};
      W_GAP: begin
        spy_rdata_o[EPC_SPY_GAP_FIRST_SHIFT+:ROW_W]         = spy_gap_first_q;
        spy_rdata_o[EPC_SPY_GAP_LAST_SHIFT+:ROW_W]          = spy_gap_last_q;
        spy_rdata_o[EPC_SPY_GAP_LANE_SHIFT+:EPC_LANE_IDX_W] = spy_gap_lane_q;
        spy_rdata_o[EPC_SPY_GAP_ENABLE_SHIFT]               = spy_gap_enable_q;
      end
      W_ADDR:       spy_rdata_o = {22'd0, spy_addr_ram_q, spy_addr_row_q};
      W_STATUS: begin
        spy_rdata_o[EPC_SPY_STATUS_CAPTURING_SHIFT]    = spy_capture_q;
        spy_rdata_o[EPC_SPY_STATUS_TRIGGERED_SHIFT]    = spy_triggered_q;
        spy_rdata_o[EPC_SPY_STATUS_WRAPPED_SHIFT]      = spy_wrapped_q;
        spy_rdata_o[EPC_SPY_STATUS_PLAYING_SHIFT]      = spy_playing_q;
        spy_rdata_o[EPC_SPY_STATUS_START_SHIFT+:ROW_W] = spy_start;
        spy_rdata_o[EPC_SPY_STATUS_END_SHIFT+:ROW_W]   = spy_end_q;
      end
      W_THRESHOLD:  spy_rdata_o = {24'd0, mon_threshold_o};
      default: begin
        if (spy_at_data) begin
          spy_rdata_o = spy_stage_q[spy_data_word*WW+:WW];
        end
        if (spy_at_count) begin
          spy_rdata_o = mon_count_i[spy_data_word*WW+:WW];
        end
      end
    endcase
  end

endmodule
