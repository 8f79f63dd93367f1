// ============================================================================
// epc_ref_lane_sync.sv : reference hunt, confirm and lock machine
// ============================================================================

module epc_ref_lane_sync (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] phy_data_i,
    input  logic        phy_valid_i,
    input  logic        spy_play_sel_i,
    input  logic        spy_play_valid_i,
    input  logic [31:0] spy_play_data_i,
    input  logic        cfg_force_hunt_i,
    output logic [ 1:0] ref_state_o,
    output logic        ref_loss_o
);

  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] CONFIRM = 2'd1;
  localparam logic [1:0] LOCKED = 2'd2;
  localparam logic [6:0] MARKER = 7'h59;
  localparam logic [3:0] POS_CRC = 4'd9;
  localparam logic [1:0] MISS_LAST = 2'd3;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic [31:0] word_q;
  logic        valid_q;
  logic [ 1:0] state_q;
  logic [ 3:0] pos_q;
  logic [15:0] crc_q;
  logic        second_q;
  logic [ 1:0] miss_q;
  logic        loss_q;

  always_ff @(posedge clk) word_q <= phy_data_i;

  // spy playback enters behind the pin register
  wire [31:0] word = spy_play_sel_i ? spy_play_data_i : word_q;
  wire        valid = spy_play_sel_i ? spy_play_valid_i : valid_q;

  wire        marker_hit = valid && word[31:25] == MARKER;

  // The CRC is the bit-serial reference rather than epc_crc16_d32, so that a
  // fault in the unit's own CRC step shows here as well.
  wire [15:0] crc_seed = (state_q == HUNT || pos_q == 4'd0) ? CRC_INIT : crc_q;
  wire [15:0] crc_next;

  epc_ref_crc16 u_crc (
      .crc_i (crc_seed),
      .data_i(word),
      .crc_o (crc_next)
  );

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  logic [1:0] state_d;
  logic [3:0] pos_d;
  logic       second_d;
  logic [1:0] miss_d;
  logic       loss_d;

  always_comb begin
    state_d  = state_q;
    pos_d    = (pos_q == POS_CRC) ? 4'd0 : pos_q + 4'd1;
    second_d = second_q;
    miss_d   = miss_q;
    loss_d   = 1'b0;

    case (state_q)
      HUNT: begin
        if (marker_hit) begin
          state_d  = CONFIRM;
          pos_d    = 4'd1;
          second_d = 1'b0;
        end
      end

      CONFIRM: begin
        if (!valid || (pos_q == 4'd0 && !marker_hit) ||
            (pos_q == POS_CRC && word != {16'h0000, crc_q})) begin
          state_d = HUNT;
        end else if (pos_q == POS_CRC) begin
          second_d = 1'b1;
          if (second_q) begin
            state_d = LOCKED;
            miss_d  = 2'd0;
          end
        end
      end

      default: begin
        if (pos_q == 4'd0) begin
          if (marker_hit) begin
            miss_d = 2'd0;
          end else if (miss_q == MISS_LAST) begin
            state_d = HUNT;
            loss_d  = 1'b1;
          end else begin
            miss_d = miss_q + 2'd1;
          end
        end
      end
    endcase

    if (cfg_force_hunt_i) begin
      state_d = HUNT;
      loss_d  = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      state_q  <= HUNT;
      pos_q    <= 4'd0;
      crc_q    <= CRC_INIT;
      second_q <= 1'b0;
      miss_q   <= 2'd0;
      loss_q   <= 1'b0;
    end else begin
      valid_q  <= phy_valid_i;
      state_q  <= state_d;
      pos_q    <= pos_d;
      crc_q    <= crc_next;
      second_q <= second_d;
      miss_q   <= miss_d;
      loss_q   <= loss_d;
    end
  end

  assign ref_state_o = state_q;
  assign ref_loss_o  = loss_q;

endmodule
