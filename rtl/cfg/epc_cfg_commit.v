// ============================================================================
// epc_cfg_commit.v : commit controller, epoch counter and ring
// ============================================================================

module epc_cfg_commit (
    input  wire        clk,
    input  wire        rst_n,
    // control pulses and setup
    input  wire        cfg_arm_i,
    input  wire        cfg_disarm_i,
    input  wire [11:0] cfg_commit_bx_i,
    // crossing timeline
    input  wire [ 3:0] bxt_offset_i,
    input  wire [11:0] bxt_left_bx_i,
    input  wire [ 4:0] bxt_left_seq_i,
    input  wire [ 4:0] bxt_down_seq_i,
    input  wire [ 4:0] bxt_main_seq_i,
    input  wire [ 3:0] frm_out_epoch_i,
    input  wire        cfg_delay_moved_i,
    // commit state
    output reg         cfg_armed_o,
    output reg         cfg_shadow_free_o,
    output reg  [ 3:0] cfg_epoch_o,
    output wire        cfg_commit_fire_o,
    // epoch of each read point
    output reg  [ 3:0] cfg_left_epoch_o,
    output reg  [ 3:0] cfg_down_epoch_o,
    output reg  [ 3:0] cfg_main_epoch_o
);

  `include "epc_defs.vh"

  localparam [EPC_PHASE_W-1:0] OFS_ENTRY = 4'd0;
  localparam [EPC_PHASE_W-1:0] OFS_DOWN_READ = 4'd1;

  // --------------------------------------------------------------------------
  // Commit and epoch
  // --------------------------------------------------------------------------
  wire cfg_at_entry = (bxt_offset_i == OFS_ENTRY);
  wire [EPC_EPOCH_W-1:0] cfg_epoch_step = {{(EPC_EPOCH_W - 1) {1'b0}}, cfg_commit_fire_o};
  wire [EPC_EPOCH_W-1:0] cfg_epoch_d = cfg_epoch_o + cfg_epoch_step;

  assign cfg_commit_fire_o = cfg_at_entry & cfg_armed_o & (bxt_left_bx_i == cfg_commit_bx_i);

  // A firing commit beats a DISARM in the same cycle, and DISARM beats ARM.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_armed_o <= 1'b0;
    end else if (cfg_commit_fire_o || cfg_disarm_i) begin
      cfg_armed_o <= 1'b0;
    end else if (cfg_arm_i) begin
      cfg_armed_o <= 1'b1;
    end
  end

  // The old bank is busy until the framer has sent a maxima frame of the
  // current epoch, because the maxima lane is the last user of a crossing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_epoch_o       <= {EPC_EPOCH_W{1'b0}};
      cfg_shadow_free_o <= 1'b1;
    end else begin
      cfg_epoch_o       <= cfg_epoch_d;
      cfg_shadow_free_o <= (frm_out_epoch_i == cfg_epoch_d);
    end
  end

  // --------------------------------------------------------------------------
  // Epoch ring
  // --------------------------------------------------------------------------
  reg  [EPC_SLOTS*EPC_EPOCH_W-1:0] cfg_ring_q;
  reg  [            EPC_SEQ_W-1:0] cfg_left_next_q;
  wire [            EPC_SEQ_W-1:0] cfg_skip_count = bxt_left_seq_i - cfg_left_next_q;
  wire [EPC_SLOTS*EPC_EPOCH_W-1:0] cfg_ring_filled;

  // A BCR or a release-phase wait can step the sequence past entries that the
  // left point then never stamps. They get the epoch from before this cycle's
  // commit, because their crossings come ahead of the one stamped now. Entries
  // of crossings already past the left point are left alone.
  genvar slot;
  generate
    for (slot = 0; slot < EPC_SLOTS; slot = slot + 1) begin : g_fill
      localparam integer SLOT_INT = slot;
      localparam [EPC_SEQ_W-1:0] SLOT_SEQ = SLOT_INT[EPC_SEQ_W-1:0];

      wire [EPC_SEQ_W-1:0] cfg_skip_distance = SLOT_SEQ - cfg_left_next_q;
      wire cfg_skipped = (cfg_skip_distance < cfg_skip_count);

      assign cfg_ring_filled[slot*EPC_EPOCH_W+:EPC_EPOCH_W] =
          cfg_skipped ? cfg_epoch_o : cfg_ring_q[slot*EPC_EPOCH_W+:EPC_EPOCH_W];
    end
  endgenerate

  // H_LEFT <= H_DOWN < ALIGN, so the main point never reads the entry written
  // in the same cycle, and the down point reads one cycle after the write.
  // The main point can meet a skipped entry in the cycle it is filled, so it
  // reads through the fill. A new delay can make a point read an entry that
  // the left point wrote a lap earlier. It is accepted only while no commit
  // is armed or in flight, so every entry is stamped with the active epoch.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ring_q       <= {EPC_SLOTS * EPC_EPOCH_W{1'b0}};
      cfg_left_next_q  <= {EPC_SEQ_W{1'b0}};
      cfg_left_epoch_o <= {EPC_EPOCH_W{1'b0}};
      cfg_main_epoch_o <= {EPC_EPOCH_W{1'b0}};
      cfg_down_epoch_o <= {EPC_EPOCH_W{1'b0}};
    end else begin
      if (cfg_delay_moved_i) begin
        cfg_ring_q <= {EPC_SLOTS{cfg_epoch_d}};
      end else if (cfg_at_entry) begin
        cfg_ring_q <= cfg_ring_filled;
      end
      if (cfg_at_entry) begin
        cfg_ring_q[bxt_left_seq_i*EPC_EPOCH_W+:EPC_EPOCH_W] <= cfg_epoch_d;
        cfg_left_next_q <= bxt_left_seq_i + 1'b1;
        cfg_left_epoch_o <= cfg_epoch_d;
        cfg_main_epoch_o <= cfg_ring_filled[bxt_main_seq_i*EPC_EPOCH_W+:EPC_EPOCH_W];
      end
      if (bxt_offset_i == OFS_DOWN_READ) begin
        cfg_down_epoch_o <= cfg_ring_q[bxt_down_seq_i*EPC_EPOCH_W+:EPC_EPOCH_W];
      end
    end
  end

endmodule
