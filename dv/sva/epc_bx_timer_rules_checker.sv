// ============================================================================
// epc_bx_timer_rules_checker.sv : BX range, tag reads and release wait
// ============================================================================

module epc_bx_timer_rules_checker #(
    parameter int RX_COPIES = 24
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    bcr_i,
    input logic [            11:0] cfg_orbit_len_i,
    input logic [            11:0] cfg_bcr_offset_i,
    input logic [             4:0] cfg_align_i,
    input logic [             3:0] phase,
    input logic [            11:0] bx,
    input logic [             3:0] offset,
    input logic                    start,
    input logic [             4:0] left_seq,
    input logic [             4:0] down_seq,
    input logic [             4:0] main_seq,
    input logic [             3:0] tag_re,
    input logic [            19:0] tag_raddr,
    input logic [            11:0] left_bx,
    input logic [            11:0] main_bx,
    input logic [            15:0] aln_offsets,
    input logic [            11:0] cfg_left_bx,
    input logic [             4:0] cfg_left_seq,
    input logic [             4:0] cfg_down_seq,
    input logic [             4:0] cfg_main_seq,
    input logic [ RX_COPIES*4-1:0] rx_phase,
    input logic [RX_COPIES*12-1:0] rx_bx,
    input logic [ RX_COPIES*4-1:0] rx_offset,
    input logic [RX_COPIES*12-1:0] rx_main_bx,
    input logic [ RX_COPIES*5-1:0] rx_main_seq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [3:0] OFFSET_WAIT = 4'd10;
  localparam int ORBIT_SETTLE = 24;

  // cycles since ORBIT_LEN last changed, up to the settling time
  logic [11:0] orbit_q;
  logic [11:0] bcr_offset_q;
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

  always_ff @(posedge clk) begin
    orbit_q      <= cfg_orbit_len_i;
    bcr_offset_q <= cfg_bcr_offset_i;
  end

  // A pulse in cycle t is decided by the lead timeline in t + 1, with the
  // setup values of that cycle, and the units see the decision in t + 2.
  logic [1:0] bcr_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcr_pipe_q <= 2'b00;
    else bcr_pipe_q <= {bcr_pipe_q[0], bcr_i};
  end

  wire settled = orbit_age >= ORBIT_SETTLE && cfg_orbit_len_i == orbit_q;
  wire [11:0] bx_next = (13'(bx) + 13'd1 >= 13'(orbit_q)) ? 12'd0 : bx + 12'd1;
  wire jump = bcr_pipe_q[1] && !(phase == 4'd9 && bx_next == bcr_offset_q);

  // A BX ID that a shorter orbit left behind wraps at the first step that
  // sees the new length, up to two crossings after the write.
  a_bx_range :
  assert property (settled |-> bx < cfg_orbit_len_i);

  a_wait_entry :
  assert property (settled && $stable(
      cfg_bcr_offset_i
  ) ##1 offset == OFFSET_WAIT |-> $past(
      !jump && offset >= 4'd9
  ));

  // --------------------------------------------------------------------------
  // Tag RAM read port
  // --------------------------------------------------------------------------
  a_tag_copies :
  assert property (tag_re == {4{tag_re[0]}} && tag_raddr == {4{tag_raddr[4:0]}});

  a_tag_strobe :
  assert property (tag_re[0] == (start || offset == 4'd0 || offset == 4'd7));

  a_tag_halo_slot :
  assert property (tag_re[0] && !start |-> tag_raddr[4:0] == ((offset == 4'd0) ? left_seq :
                                                                                  down_seq));

  // The main slot is formed with the ALIGN of the cycle before the load.
  a_tag_main_slot :
  assert property (start && $stable(cfg_align_i) |=> main_seq == $past(tag_raddr[4:0]));

  // --------------------------------------------------------------------------
  // Consumer copies
  // --------------------------------------------------------------------------
  // Checked from the first cycle out of reset, whose values no load set.
  a_unit_copies :
  assert property (aln_offsets == {4{offset}} && cfg_left_bx == left_bx && cfg_left_seq == left_seq &&
                   cfg_down_seq == down_seq && cfg_main_seq == main_seq);

  a_rx_copies :
  assert property (rx_phase == {RX_COPIES{phase}} && rx_bx == {RX_COPIES{bx}} &&
                   rx_offset == {RX_COPIES{offset}} && rx_main_bx == {RX_COPIES{main_bx}} &&
                   rx_main_seq == {RX_COPIES{main_seq}});

endmodule

bind epc_bx_timer epc_bx_timer_rules_checker #(
    .RX_COPIES(RX_COPIES)
) u_bx_timer_rules_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .bcr_i           (bcr_i),
    .cfg_orbit_len_i (cfg_orbit_len_i),
    .cfg_bcr_offset_i(cfg_bcr_offset_i),
    .cfg_align_i     (cfg_align_i),
    .phase           (bxt_phase_o),
    .bx              (bxt_bx_o),
    .offset          (bxt_cfg_offset_o),
    .start           (bxt_start_q),
    .left_seq        (bxt_left_seq_o),
    .down_seq        (bxt_down_seq_o),
    .main_seq        (bxt_main_seq_o),
    .tag_re          (bxt_tag_re_o),
    .tag_raddr       (bxt_tag_raddr_o),
    .left_bx         (bxt_left_bx_o),
    .main_bx         (bxt_main_bx_o),
    .aln_offsets     (bxt_aln_offsets_o),
    .cfg_left_bx     (bxt_cfg_left_bx_o),
    .cfg_left_seq    (bxt_cfg_left_seq_o),
    .cfg_down_seq    (bxt_cfg_down_seq_o),
    .cfg_main_seq    (bxt_cfg_main_seq_o),
    .rx_phase        (bxt_rx_phase_o),
    .rx_bx           (bxt_rx_bx_o),
    .rx_offset       (bxt_rx_offset_o),
    .rx_main_bx      (bxt_rx_main_bx_o),
    .rx_main_seq     (bxt_rx_main_seq_o)
);
