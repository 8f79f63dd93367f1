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

  a_delay_idle :
  assert property (cfg_delay_moved_i |-> !cfg_armed_o && cfg_shadow_free_o);

  // A point reads crossings in order, so its epoch steps by one at a commit
  // and never back, not even after a BCR that skipped ring entries.
  a_main_order :
  assert property (##1 cfg_main_epoch_o - $past(cfg_main_epoch_o) <= 4'd1);

  a_down_order :
  assert property (##1 cfg_down_epoch_o - $past(cfg_down_epoch_o) <= 4'd1);

  // once the shadow bank is free, no crossing at a read point uses it
  a_drained :
  assert property (cfg_shadow_free_o |->
                   cfg_down_epoch_o == cfg_epoch_o && cfg_main_epoch_o == cfg_epoch_o);

endmodule

bind epc_cfg_commit epc_cfg_commit_checker u_cfg_commit_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_arm_i        (cfg_arm_i),
    .cfg_disarm_i     (cfg_disarm_i),
    .cfg_commit_bx_i  (cfg_commit_bx_i),
    .bxt_offset_i     (bxt_offset_i),
    .bxt_left_bx_i    (bxt_left_bx_i),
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
