// ============================================================================
// epc_monitor.v : per-block tower occupancy counts
// ============================================================================

module epc_monitor #(
    parameter integer COUNT_W = 32
) (
    input  wire                 clk,
    input  wire                 rst_n,
    // tower image row groups
    input  wire                 twr_valid_i,
    input  wire [          2:0] twr_idx_i,
    // row slots 0 and 5 and column 16 are halo, not counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        815:0] twr_rows_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // bit 0 of the epoch names the bank
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          3:0] twr_epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          3:0] cfg_chip_mode_i,
    // first cycle of a restarted timeline
    input  wire                 bxt_restart_i,
    // registers
    input  wire [          7:0] mon_threshold_i,
    input  wire                 mon_snapshot_i,
    input  wire                 mon_clear_i,
    output reg  [8*COUNT_W-1:0] mon_count_o
);

  `include "epc_defs.vh"

  // verilog_format: off
  localparam integer HALF      = EPC_BLOCK_DIM;
  localparam integer GROUP     = EPC_ROWS_PER_WORD;
  localparam integer HITS      = GROUP * EPC_COLS;
  localparam integer HALF_HITS = GROUP * HALF;
  localparam integer PART_W    = 7;
  localparam integer HALF_W    = 6;
  localparam integer ROW_W     = EPC_HALO_COLS * EPC_ET_W;
  localparam [2:0]   LAST_IDX  = 3'd7;
  localparam integer CUT_NEAR  = 4;
  localparam integer CUT_FAR   = 12;
  // verilog_format: on

  genvar row;
  genvar col;
  genvar block;

  // --------------------------------------------------------------------------
  // Threshold compare
  // --------------------------------------------------------------------------
  wire            mon_bank = twr_epoch_i[0];
  wire [     1:0] mon_mode = cfg_chip_mode_i[mon_bank*2+:2];
  wire [HITS-1:0] mon_hit;

  // one threshold per crossing, taken with its first row group
  reg  [     7:0] mon_threshold_q;
  wire [     7:0] mon_threshold = (twr_idx_i == 3'd0) ? mon_threshold_i : mon_threshold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_threshold_q <= 8'd0;
    end else if (twr_valid_i && twr_idx_i == 3'd0) begin
      mon_threshold_q <= mon_threshold_i;
    end
  end

  // hit bit row*16 + col for the group's own rows
  generate
    for (row = 0; row < GROUP; row = row + 1) begin : g_row
      for (col = 0; col < EPC_COLS; col = col + 1) begin : g_col
        assign mon_hit[row*EPC_COLS+col] =
            twr_rows_i[(row+1)*ROW_W+col*EPC_ET_W+:EPC_ET_W] >= mon_threshold;
      end
    end
  endgenerate

  reg            mon_valid_s1;
  reg [     2:0] mon_idx_s1;
  reg            mon_skip_s1;
  reg [HITS-1:0] mon_hit_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_valid_s1 <= 1'b0;
      mon_idx_s1   <= 3'd0;
      mon_skip_s1  <= 1'b0;
      mon_hit_s1   <= {HITS{1'b0}};
    end else begin
      mon_valid_s1 <= twr_valid_i;
      mon_idx_s1   <= twr_idx_i;
      mon_skip_s1  <= (mon_mode == EPC_MODE_SEL);
      mon_hit_s1   <= mon_hit;
    end
  end

  // --------------------------------------------------------------------------
  // Population counts, left and right block of the group
  // --------------------------------------------------------------------------
  // hit counts per half
  wire [HALF_HITS-1:0] mon_left_hits;
  wire [HALF_HITS-1:0] mon_right_hits;
  wire [   HALF_W-1:0] mon_left_sum;
  wire [   HALF_W-1:0] mon_right_sum;

  generate
    for (row = 0; row < GROUP; row = row + 1) begin : g_split
      assign mon_left_hits[row*HALF+:HALF]  = mon_hit_s1[row*EPC_COLS+:HALF];
      assign mon_right_hits[row*HALF+:HALF] = mon_hit_s1[row*EPC_COLS+HALF+:HALF];
    end
  endgenerate

  epc_monitor_popcount u_left_count (
      .hits_i (mon_left_hits),
      .count_o(mon_left_sum)
  );

  epc_monitor_popcount u_right_count (
      .hits_i (mon_right_hits),
      .count_o(mon_right_sum)
  );

  reg              mon_valid_s2;
  reg [       2:0] mon_idx_s2;
  reg              mon_skip_s2;
  reg [HALF_W-1:0] mon_left_s2;
  reg [HALF_W-1:0] mon_right_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_valid_s2 <= 1'b0;
      mon_idx_s2   <= 3'd0;
      mon_skip_s2  <= 1'b0;
      mon_left_s2  <= {HALF_W{1'b0}};
      mon_right_s2 <= {HALF_W{1'b0}};
    end else begin
      mon_valid_s2 <= mon_valid_s1;
      mon_idx_s2   <= mon_idx_s1;
      mon_skip_s2  <= mon_skip_s1;
      mon_left_s2  <= mon_left_sum;
      mon_right_s2 <= mon_right_sum;
    end
  end

  // --------------------------------------------------------------------------
  // Crossing totals
  // --------------------------------------------------------------------------
  reg  [PART_W-1:0] mon_part_q                                      [0:EPC_NUM_BLOCKS-1];
  reg               mon_skip_q;
  reg               mon_add_q;

  wire              mon_first = mon_valid_s2 & (mon_idx_s2 == 3'd0);

  generate
    for (block = 0; block < EPC_NUM_BLOCKS; block = block + 1) begin : g_part
      localparam integer BLOCK_ROW_INT = block / 2;
      localparam [1:0] BLOCK_ROW = BLOCK_ROW_INT[1:0];
      wire [HALF_W-1:0] sum = (block % 2 == 0) ? mon_left_s2 : mon_right_s2;
      wire mine = mon_valid_s2 & (mon_idx_s2[2:1] == BLOCK_ROW);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mon_part_q[block] <= {PART_W{1'b0}};
        end else if (mine) begin
          mon_part_q[block] <= (mon_idx_s2[0] ? mon_part_q[block] : {PART_W{1'b0}}) + {1'b0, sum};
        end
      end
    end
  endgenerate

  // A restart in the nine cycles after a main release check cuts that
  // crossing's stream, or starts one that no check made. The last group
  // reaches stage 2 fourteen cycles after the check, so the add is dropped
  // when a restart began 5 to 13 cycles before it.
  reg  [CUT_FAR:0] mon_restart_q;
  wire             mon_cut = |mon_restart_q[CUT_FAR:CUT_NEAR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_restart_q <= {(CUT_FAR + 1) {1'b0}};
    end else begin
      mon_restart_q <= {mon_restart_q[CUT_FAR-1:0], bxt_restart_i};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_skip_q <= 1'b0;
      mon_add_q  <= 1'b0;
    end else begin
      if (mon_valid_s2) begin
        mon_skip_q <= mon_first ? mon_skip_s2 : (mon_skip_q | mon_skip_s2);
      end
      mon_add_q <= mon_valid_s2 & (mon_idx_s2 == LAST_IDX) & ~mon_cut;
    end
  end

  // --------------------------------------------------------------------------
  // Live counts and snapshot
  // --------------------------------------------------------------------------
  wire mon_add = mon_add_q & ~mon_skip_q;

  generate
    for (block = 0; block < EPC_NUM_BLOCKS; block = block + 1) begin : g_count
      reg [COUNT_W-1:0] live_q;
      wire [  COUNT_W:0] total = {1'b0, live_q} + {{(COUNT_W + 1 - PART_W) {1'b0}}, mon_part_q[block]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= {COUNT_W{1'b0}};
        end else if (mon_clear_i) begin
          live_q <= {COUNT_W{1'b0}};
        end else if (mon_add) begin
          live_q <= total[COUNT_W] ? {COUNT_W{1'b1}} : total[COUNT_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mon_count_o[block*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (mon_snapshot_i) begin
          mon_count_o[block*COUNT_W+:COUNT_W] <= live_q;
        end
      end
    end
  endgenerate

endmodule
