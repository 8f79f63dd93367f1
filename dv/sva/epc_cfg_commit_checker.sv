// ============================================================================
// epc_cfg_commit_checker.sv : commit, epoch and bank drain rules
// ============================================================================

module epc_cfg_commit_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_arm_i,
    input logic        cfg_disarm_i,
    input logic [11:0] cfg_commit_bx_i,
    input logic [ 3:0] bxt_offset_i,
    input logic [11:0] bxt_left_bx_i,
    input logic [ 4:0] bxt_left_seq_i,
    input logic [ 4:0] bxt_down_seq_i,
    input logic [ 4:0] bxt_main_seq_i,
    input logic        cfg_delay_moved_i,
    input logic [ 3:0] frm_out_epoch_i,
    input logic        cfg_armed_o,
    input logic        cfg_shadow_free_o,
    input logic [ 3:0] cfg_epoch_o,
    input logic        cfg_commit_fire_o,
    input logic [ 3:0] cfg_left_epoch_o,
    input logic [ 3:0] cfg_down_epoch_o,
    input logic [ 3:0] cfg_main_epoch_o
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // commit and epoch
  a_fire_at_bx :
  assert property (cfg_commit_fire_o == (cfg_armed_o && bxt_offset_i == 4'd0 &&
                                         bxt_left_bx_i == cfg_commit_bx_i));

  a_epoch_step :
  assert property (##1 cfg_epoch_o == $past(cfg_epoch_o) + {3'd0, $past(cfg_commit_fire_o)});

  a_armed_step :
  assert property (##1 cfg_armed_o == ($past(
      !cfg_commit_fire_o && !cfg_disarm_i && (cfg_arm_i || cfg_armed_o)
  )));

  a_left_stamp :
  assert property (cfg_left_epoch_o == cfg_epoch_o);

  a_free_rule :
  assert property (##1 cfg_shadow_free_o == ($past(frm_out_epoch_i) == cfg_epoch_o));

  a_armed_free :
  assert property (cfg_armed_o |-> cfg_shadow_free_o);

  // --------------------------------------------------------------------------
  // Ring entries the left point skipped
  // --------------------------------------------------------------------------
  // A BCR that moves the timeline can step the sequence past an entry, which
  // then keeps the epoch of an earlier lap. Such an entry is stale until the
  // left point writes it again or a DELAY write fills the ring.
  logic [31:0] stale_q;
  logic        left_seen_q;
  logic [ 4:0] left_last_q;
  logic        down_stale_q;
  logic        main_stale_q;
  logic [31:0] skipped;

  always_comb begin
    skipped = '0;
    if (left_seen_q) begin
      for (int step = 1; step < 32; step++) begin
        if (5'(step) < bxt_left_seq_i - left_last_q) skipped[left_last_q+5'(step)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q      <= '0;
      left_seen_q  <= 1'b0;
      left_last_q  <= 5'd0;
      down_stale_q <= 1'b0;
      main_stale_q <= 1'b0;
    end else begin
      if (bxt_offset_i == 4'd0) begin
        main_stale_q <= stale_q[bxt_main_seq_i];
        left_seen_q  <= 1'b1;
        left_last_q  <= bxt_left_seq_i;
      end
      if (bxt_offset_i == 4'd1) down_stale_q <= stale_q[bxt_down_seq_i];
      if (cfg_delay_moved_i) begin
        stale_q <= '0;
      end else if (bxt_offset_i == 4'd0) begin
        stale_q <= (stale_q | skipped) & ~(32'd1 << bxt_left_seq_i);
      end
    end
  end

  // once the shadow bank is free, no crossing at a read point uses it
  a_drained :
  assert property (cfg_shadow_free_o |-> (down_stale_q || cfg_down_epoch_o == cfg_epoch_o) &&
                   (main_stale_q || cfg_main_epoch_o == cfg_epoch_o));

endmodule

bind epc_cfg_commit epc_cfg_commit_checker u_cfg_commit_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_arm_i        (cfg_arm_i),
    .cfg_disarm_i     (cfg_disarm_i),
    .cfg_commit_bx_i  (cfg_commit_bx_i),
    .bxt_offset_i     (bxt_offset_i),
    .bxt_left_bx_i    (bxt_left_bx_i),
    .bxt_left_seq_i   (bxt_left_seq_i),
    .bxt_down_seq_i   (bxt_down_seq_i),
    .bxt_main_seq_i   (bxt_main_seq_i),
    .cfg_delay_moved_i(cfg_delay_moved_i),
    .frm_out_epoch_i  (frm_out_epoch_i),
    .cfg_armed_o      (cfg_armed_o),
    .cfg_shadow_free_o(cfg_shadow_free_o),
    .cfg_epoch_o      (cfg_epoch_o),
    .cfg_commit_fire_o(cfg_commit_fire_o),
    .cfg_left_epoch_o (cfg_left_epoch_o),
    .cfg_down_epoch_o (cfg_down_epoch_o),
    .cfg_main_epoch_o (cfg_main_epoch_o)
);
