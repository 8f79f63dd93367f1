// ============================================================================
// epc_bx_timer_rules_checker.sv : BX range, sequence and release wait
// ============================================================================

module epc_bx_timer_rules_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bcr_i,
    input logic [11:0] cfg_orbit_len_i,
    input logic [11:0] cfg_bcr_offset_i,
    input logic [ 4:0] cfg_align_i,
    input logic [ 3:0] phase,
    input logic [11:0] bx,
    input logic [ 4:0] seq,
    input logic [ 3:0] offset,
    input logic [ 4:0] main_seq_next
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [3:0] OFFSET_WAIT = 4'd10;
  localparam int ORBIT_SETTLE = 24;

  // cycles since ORBIT_LEN last changed, up to the settling time
  logic [11:0] orbit_q;
  int unsigned orbit_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orbit_age <= 0;
    end else if (cfg_orbit_len_i != orbit_q) begin
      orbit_age <= 0;
    end else if (orbit_age < ORBIT_SETTLE) begin
      orbit_age <= orbit_age + 1;
    end
  end

  always_ff @(posedge clk) orbit_q <= cfg_orbit_len_i;

  wire settled = orbit_age >= ORBIT_SETTLE && cfg_orbit_len_i == orbit_q;
  wire [11:0] bx_next = (13'(bx) + 13'd1 >= 13'(cfg_orbit_len_i)) ? 12'd0 : bx + 12'd1;
  wire jump = bcr_i && !(phase == 4'd9 && bx_next == cfg_bcr_offset_i);

  // A BX ID that a shorter orbit left behind wraps at the first step that
  // sees the new length, up to two crossings after the write.
  a_bx_range :
  assert property (settled |-> bx < cfg_orbit_len_i);

  a_main_seq_next :
  assert property (main_seq_next == seq + {4'd0, bcr_i || phase == 4'd9} - cfg_align_i);

  a_wait_entry :
  assert property (settled && $stable(
      cfg_bcr_offset_i
  ) ##1 offset == OFFSET_WAIT |-> $past(
      !jump && offset >= 4'd9
  ));

endmodule

bind epc_bx_timer epc_bx_timer_rules_checker u_bx_timer_rules_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .bcr_i           (bcr_i),
    .cfg_orbit_len_i (cfg_orbit_len_i),
    .cfg_bcr_offset_i(cfg_bcr_offset_i),
    .cfg_align_i     (cfg_align_i),
    .phase           (bxt_phase_o),
    .bx              (bxt_bx_o),
    .seq             (bxt_seq_q),
    .offset          (bxt_offset_o),
    .main_seq_next   (bxt_main_seq_next_o)
);
