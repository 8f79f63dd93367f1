// ============================================================================
// epc_bx_timer.v : crossing phase, local BX and read points
// ============================================================================

module epc_bx_timer #(
    parameter integer RX_COPIES = 24
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    bcr_i,
    // setup
    input  wire [            11:0] cfg_orbit_len_i,
    input  wire [            11:0] cfg_bcr_offset_i,
    input  wire [             4:0] cfg_h_left_i,
    input  wire [             4:0] cfg_h_down_i,
    input  wire [             4:0] cfg_align_i,
    input  wire [             3:0] cfg_release_phase_i,
    input  wire                    cfg_setup_moved_i,
    // local time, spy copy
    output wire [             3:0] bxt_phase_o,
    output wire [            11:0] bxt_bx_o,
    // schedule and read points, aligner copy
    output wire [            15:0] bxt_aln_offsets_o,
    output wire                    bxt_aln_odd_o,
    output wire [             2:0] bxt_select_o,
    output wire [            11:0] bxt_left_bx_o,
    output wire [             4:0] bxt_left_seq_o,
    output wire [            11:0] bxt_down_bx_o,
    output wire [             4:0] bxt_down_seq_o,
    output wire [            11:0] bxt_main_bx_o,
    output wire [             4:0] bxt_main_seq_o,
    // tag RAM read port, one copy per lane group
    output wire [             3:0] bxt_tag_re_o,
    output wire [            19:0] bxt_tag_raddr_o,
    // schedule and read points, configuration copy
    output wire [             3:0] bxt_cfg_offset_o,
    output wire [            11:0] bxt_cfg_left_bx_o,
    output wire [             4:0] bxt_cfg_left_seq_o,
    output wire [             4:0] bxt_cfg_down_seq_o,
    output wire [             4:0] bxt_cfg_main_seq_o,
    // receiver copies, one per lane
    output wire [ RX_COPIES*4-1:0] bxt_rx_phase_o,
    output wire [RX_COPIES*12-1:0] bxt_rx_bx_o,
    output wire [ RX_COPIES*4-1:0] bxt_rx_offset_o,
    output wire [RX_COPIES*12-1:0] bxt_rx_main_bx_o,
    output wire [ RX_COPIES*5-1:0] bxt_rx_main_seq_o,
    // status
    output wire                    bxt_disturbed_o,
    output wire                    bxt_discard_o,
    output wire                    bxt_restart_o,
    output wire                    bxt_bcr_error_o,
    output wire                    bxt_synced_o
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  localparam integer BXE_W = EPC_BX_W + 1;
  localparam integer DISTURB_W = 6;
  localparam integer PHASE_LAST_INT = EPC_PHASES - 1;

  localparam [EPC_PHASE_W-1:0] PHASE_ZERO = {EPC_PHASE_W{1'b0}};
  localparam [EPC_PHASE_W-1:0] PHASE_ONE = {{(EPC_PHASE_W - 1) {1'b0}}, 1'b1};
  localparam [EPC_PHASE_W-1:0] PHASE_LAST = PHASE_LAST_INT[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] PHASE_COUNT = EPC_PHASES[EPC_PHASE_W-1:0];
  localparam [DISTURB_W-1:0] DISTURB_COUNT = EPC_BCR_DISTURB[DISTURB_W-1:0];

  // Offset held while a new release phase waits for its first cycle. It is
  // even, like the offset-0 cycle it replaces, and no unit acts on it.
  localparam [EPC_PHASE_W-1:0] OFFSET_WAIT = PHASE_COUNT;

  // tag reads: main before offset 0, left at its check less one, down likewise
  localparam integer LEFT_TAG_INT = EPC_OFS_LEFT_CHECK - 1;
  localparam integer DOWN_TAG_INT = EPC_OFS_DOWN_CHECK - 1;
  localparam [EPC_PHASE_W-1:0] OFS_LEFT_TAG = LEFT_TAG_INT[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] OFS_DOWN_TAG = DOWN_TAG_INT[EPC_PHASE_W-1:0];

  // The pin flop sits on the timer's own reset with nothing in front of it.
  reg bxt_bcr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_bcr_q <= 1'b0;
    end else begin
      bxt_bcr_q <= bcr_i;
    end
  end

  // --------------------------------------------------------------------------
  // Lead timeline
  // --------------------------------------------------------------------------
  // These registers run one cycle ahead of the timeline that the units see.
  // Every output is loaded from them, so the units' timeline is their
  // registered copy, and whatever the aligner needs a cycle ahead is decoded
  // from their next state into flops.
  reg [EPC_PHASE_W-1:0] bxt_phase_q;
  reg [EPC_PHASE_W-1:0] bxt_offset_q;
  reg [EPC_BX_W-1:0] bxt_bx_q;
  reg [EPC_SEQ_W-1:0] bxt_seq_q;
  reg [EPC_PHASE_W-1:0] bxt_release_q;
  reg bxt_wait_q;

  wire bxt_phase_last = (bxt_phase_q == PHASE_LAST);
  wire bxt_phase_enter = bxt_bcr_q | bxt_phase_last;

  // The step stores the BX ID plus one, and the wrap is applied in the next
  // cycle, at lead phase 0, with the orbit length of that cycle. An ORBIT_LEN
  // write in the step cycle then decides the wrap, in either direction. A
  // BX ID at or above a shorter orbit keeps its value until that step.
  wire bxt_bx_wrap_due = (bxt_phase_q == PHASE_ZERO) & (bxt_bx_q >= cfg_orbit_len_i);
  wire [EPC_BX_W-1:0] bxt_bx_now = bxt_bx_wrap_due ? {EPC_BX_W{1'b0}} : bxt_bx_q;

  // successor with the orbit wrap, for the BCR check
  wire [BXE_W-1:0] bxt_bx_plus = {1'b0, bxt_bx_q} + 1'b1;
  wire bxt_bx_wrap = (bxt_bx_plus >= {1'b0, cfg_orbit_len_i});
  wire [EPC_BX_W-1:0] bxt_bx_succ = bxt_bx_wrap ? {EPC_BX_W{1'b0}} : bxt_bx_plus[EPC_BX_W-1:0];

  wire [EPC_PHASE_W-1:0] bxt_phase_d = bxt_phase_enter ? PHASE_ZERO : bxt_phase_q + 1'b1;
  wire [EPC_BX_W-1:0] bxt_bx_d = bxt_bcr_q ? cfg_bcr_offset_i :
                                bxt_phase_last ? bxt_bx_plus[EPC_BX_W-1:0] : bxt_bx_now;
  wire [EPC_SEQ_W-1:0] bxt_seq_d = bxt_phase_enter ? bxt_seq_q + 1'b1 : bxt_seq_q;

  // A BCR on the wrap that loads the BX ID the count reaches anyway changes
  // nothing. Any other one moves the timeline.
  wire bxt_bcr_natural = bxt_phase_last & (bxt_bx_succ == cfg_bcr_offset_i);
  wire bxt_bcr_jump = bxt_bcr_q & ~bxt_bcr_natural;

  // --------------------------------------------------------------------------
  // Schedule offset
  // --------------------------------------------------------------------------
  // A BCR that moves the timeline takes a new release phase at once. Otherwise
  // the schedule crossing in progress runs to offset 9, and the next one
  // starts in the first cycle whose phase is the new release phase.
  wire [EPC_PHASE_W-1:0] bxt_release = bxt_bcr_jump ? cfg_release_phase_i : bxt_release_q;
  wire bxt_release_new = (cfg_release_phase_i != bxt_release_q);
  wire bxt_wait_enter = ~bxt_bcr_jump & bxt_release_new & (bxt_offset_q == PHASE_LAST);
  wire bxt_waiting = ~bxt_bcr_jump & (bxt_wait_q | bxt_wait_enter);
  wire bxt_wait_done = bxt_waiting & (bxt_phase_d == cfg_release_phase_i);

  // offset by compare and add
  wire [EPC_PHASE_W-1:0] bxt_offset_run = (bxt_phase_d >= bxt_release) ?
                                          bxt_phase_d - bxt_release :
                                          bxt_phase_d + PHASE_COUNT - bxt_release;
  wire [EPC_PHASE_W-1:0] bxt_offset_d = bxt_wait_done ? PHASE_ZERO :
                                        bxt_waiting ? OFFSET_WAIT : bxt_offset_run;
  wire bxt_offset_enter = (bxt_offset_d == PHASE_ZERO);

  // The lead leaves reset in the second cycle of the units' timeline.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_phase_q   <= PHASE_ONE;
      bxt_offset_q  <= PHASE_ONE;
      bxt_bx_q      <= {EPC_BX_W{1'b0}};
      bxt_seq_q     <= {EPC_SEQ_W{1'b0}};
      bxt_release_q <= EPC_RST_PHASE;
      bxt_wait_q    <= 1'b0;
    end else begin
      bxt_phase_q   <= bxt_phase_d;
      bxt_offset_q  <= bxt_offset_d;
      bxt_bx_q      <= bxt_bx_d;
      bxt_seq_q     <= bxt_seq_d;
      bxt_release_q <= (bxt_bcr_jump | bxt_wait_done) ? cfg_release_phase_i : bxt_release_q;
      bxt_wait_q    <= bxt_waiting & ~bxt_wait_done;
    end
  end

  // --------------------------------------------------------------------------
  // Schedule strobes
  // --------------------------------------------------------------------------
  // bxt_start_q is high in the cycle before every offset 0 of the units'
  // timeline, which is when the read points load.
  localparam integer SELECT_MAIN_INT = EPC_OFS_MAIN_CHECK + 1;
  localparam integer SELECT_LEFT_INT = EPC_OFS_LEFT_CHECK + 1;
  localparam integer SELECT_DOWN_INT = EPC_OFS_DOWN_CHECK + 1;
  localparam [EPC_PHASE_W-1:0] SELECT_MAIN = SELECT_MAIN_INT[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] SELECT_LEFT = SELECT_LEFT_INT[EPC_PHASE_W-1:0];
  localparam [EPC_PHASE_W-1:0] SELECT_DOWN = SELECT_DOWN_INT[EPC_PHASE_W-1:0];

  reg [2:0] bxt_select_q;
  reg bxt_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_select_q <= 3'b000;
      bxt_start_q  <= 1'b0;
    end else begin
      bxt_select_q <= {
        bxt_offset_q == SELECT_DOWN, bxt_offset_q == SELECT_LEFT, bxt_offset_q == SELECT_MAIN
      };
      bxt_start_q <= bxt_offset_enter;
    end
  end

  // --------------------------------------------------------------------------
  // BCR check and status
  // --------------------------------------------------------------------------
  // Decisions are made on the lead timeline and registered once more, so the
  // restart, error and synced outputs change with the units' phase 0.
  reg  bxt_synced_q;
  reg  bxt_bcr_error_q;
  reg  bxt_restart_q;
  reg  bxt_synced_out_q;
  reg  bxt_bcr_error_out_q;
  reg  bxt_restart_out_q;

  wire bxt_bcr_error = bxt_bcr_jump & bxt_synced_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_synced_q        <= 1'b0;
      bxt_bcr_error_q     <= 1'b0;
      bxt_restart_q       <= 1'b0;
      bxt_synced_out_q    <= 1'b0;
      bxt_bcr_error_out_q <= 1'b0;
      bxt_restart_out_q   <= 1'b0;
    end else begin
      bxt_synced_q        <= bxt_synced_q | bxt_bcr_q;
      bxt_bcr_error_q     <= bxt_bcr_error;
      bxt_restart_q       <= bxt_bcr_jump;
      bxt_synced_out_q    <= bxt_synced_q;
      bxt_bcr_error_out_q <= bxt_bcr_error_q;
      bxt_restart_out_q   <= bxt_restart_q;
    end
  end

  // --------------------------------------------------------------------------
  // Disturbed crossings
  // --------------------------------------------------------------------------
  // A BCR that moves the timeline, the first one included, or a setup write
  // that moves it after the first BCR, flags the next 32 schedule crossings,
  // because the held frames were stored on the old timeline. Every schedule
  // crossing that starts while BX_SYNCED is clear is flagged as well, because
  // a setup write can then repeat or skip a crossing. bxt_synced_q is
  // BX_SYNCED of the next cycle.
  reg bxt_disturbed_q;
  reg [DISTURB_W-1:0] bxt_disturb_count_q;

  wire bxt_setup_error = cfg_setup_moved_i & bxt_synced_out_q;
  wire [DISTURB_W-1:0] bxt_disturb_count = (bxt_restart_q | bxt_setup_error) ? DISTURB_COUNT :
                                           bxt_disturb_count_q;
  wire bxt_disturb_pending = (bxt_disturb_count != {DISTURB_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_disturbed_q     <= 1'b1;
      bxt_disturb_count_q <= {DISTURB_W{1'b0}};
    end else if (bxt_start_q) begin
      bxt_disturbed_q     <= bxt_disturb_pending | ~bxt_synced_q;
      bxt_disturb_count_q <= bxt_disturb_count - {{(DISTURB_W - 1) {1'b0}}, bxt_disturb_pending};
    end else begin
      bxt_disturb_count_q <= bxt_disturb_count;
    end
  end

  // --------------------------------------------------------------------------
  // Discard after a setup write
  // --------------------------------------------------------------------------
  // The receivers clear their slots on the edge that ends the cycle after a
  // write that moves the timeline, so a check in that cycle still finds the
  // old valid bits. This flop makes the aligner fail every check there.
  reg bxt_discard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_discard_q <= 1'b0;
    end else begin
      bxt_discard_q <= cfg_setup_moved_i;
    end
  end

  // --------------------------------------------------------------------------
  // Read points
  // --------------------------------------------------------------------------
  // Each point subtracts its delay from the lead BX and adds the orbit length
  // back when the difference is negative. After a write that lowers ORBIT_LEN
  // below the BX ID, the difference can reach the new length, and the length
  // is then taken off once. The points load in the cycle before offset 0 with
  // the setup values of that cycle.
  //
  // The timeline leaves reset at offset 0 with no load before it, so every
  // point and copy resets to the load that BX ID 0 and sequence 0 would give
  // with the reset values of DELAY and ORBIT_LEN.
  function automatic [EPC_BX_W-1:0] point_bx;
    input [EPC_BX_W-1:0] bx;
    input [EPC_DELAY_W-1:0] delay;
    input [EPC_BX_W-1:0] orbit;
    reg [BXE_W-1:0] diff;
    reg [BXE_W-1:0] over;
    begin
      diff = {1'b0, bx} - {{(BXE_W - EPC_DELAY_W) {1'b0}}, delay};
      over = diff - {1'b0, orbit};
      if (diff[EPC_BX_W]) begin
        point_bx = diff[EPC_BX_W-1:0] + orbit;
      end else if (!over[EPC_BX_W]) begin
        point_bx = over[EPC_BX_W-1:0];
      end else begin
        point_bx = diff[EPC_BX_W-1:0];
      end
    end
  endfunction

  localparam [EPC_BX_W-1:0] BX_ZERO = {EPC_BX_W{1'b0}};
  localparam [EPC_SEQ_W-1:0] SEQ_ZERO = {EPC_SEQ_W{1'b0}};
  localparam [EPC_BX_W-1:0] RST_LEFT_BX = point_bx(BX_ZERO, EPC_RST_H_LEFT, EPC_RST_ORBIT_LEN);
  localparam [EPC_BX_W-1:0] RST_DOWN_BX = point_bx(BX_ZERO, EPC_RST_H_DOWN, EPC_RST_ORBIT_LEN);
  localparam [EPC_BX_W-1:0] RST_MAIN_BX = point_bx(BX_ZERO, EPC_RST_ALIGN, EPC_RST_ORBIT_LEN);
  localparam [EPC_SEQ_W-1:0] RST_LEFT_SEQ = SEQ_ZERO - EPC_RST_H_LEFT;
  localparam [EPC_SEQ_W-1:0] RST_DOWN_SEQ = SEQ_ZERO - EPC_RST_H_DOWN;
  localparam [EPC_SEQ_W-1:0] RST_MAIN_SEQ = SEQ_ZERO - EPC_RST_ALIGN;

  (* keep *) reg [EPC_BX_W-1:0] bxt_left_bx_q;
  (* keep *) reg [EPC_BX_W-1:0] bxt_down_bx_q;
  (* keep *) reg [EPC_BX_W-1:0] bxt_main_bx_q;
  (* keep *) reg [EPC_SEQ_W-1:0] bxt_left_seq_q;
  (* keep *) reg [EPC_SEQ_W-1:0] bxt_down_seq_q;
  (* keep *) reg [EPC_SEQ_W-1:0] bxt_main_seq_q;

  wire [EPC_BX_W-1:0] bxt_left_bx_d = point_bx(bxt_bx_now, cfg_h_left_i, cfg_orbit_len_i);
  wire [EPC_BX_W-1:0] bxt_down_bx_d = point_bx(bxt_bx_now, cfg_h_down_i, cfg_orbit_len_i);
  wire [EPC_BX_W-1:0] bxt_main_bx_d = point_bx(bxt_bx_now, cfg_align_i, cfg_orbit_len_i);
  wire [EPC_SEQ_W-1:0] bxt_left_seq_d = bxt_seq_q - cfg_h_left_i;
  wire [EPC_SEQ_W-1:0] bxt_down_seq_d = bxt_seq_q - cfg_h_down_i;
  wire [EPC_SEQ_W-1:0] bxt_main_seq_d = bxt_seq_q - cfg_align_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_left_bx_q  <= RST_LEFT_BX;
      bxt_down_bx_q  <= RST_DOWN_BX;
      bxt_main_bx_q  <= RST_MAIN_BX;
      bxt_left_seq_q <= RST_LEFT_SEQ;
      bxt_down_seq_q <= RST_DOWN_SEQ;
      bxt_main_seq_q <= RST_MAIN_SEQ;
    end else if (bxt_start_q) begin
      bxt_left_bx_q  <= bxt_left_bx_d;
      bxt_down_bx_q  <= bxt_down_bx_d;
      bxt_main_bx_q  <= bxt_main_bx_d;
      bxt_left_seq_q <= bxt_left_seq_d;
      bxt_down_seq_q <= bxt_down_seq_d;
      bxt_main_seq_q <= bxt_main_seq_d;
    end
  end

  // --------------------------------------------------------------------------
  // Tag RAM read port
  // --------------------------------------------------------------------------
  // The read strobe and slot of the next cycle are formed here and registered
  // once per lane group, so the aligner's tag RAMs are driven from flops. The
  // main tag is read in the cycle before every offset 0. After a BCR that
  // restarts the schedule it wins over the left or down tag of the crossing
  // that it cuts.
  //
  // The main slot is taken with the ALIGN value of the cycle before the point
  // load. The two differ only in the cycle after a DELAY write, which discards
  // every held frame, and the aligner then fails the stale tag by its slot.
  wire bxt_tag_left = (bxt_offset_q == OFS_LEFT_TAG);
  wire bxt_tag_down = (bxt_offset_q == OFS_DOWN_TAG);
  wire bxt_tag_re = bxt_offset_enter | bxt_tag_left | bxt_tag_down;
  wire [EPC_SEQ_W-1:0] bxt_tag_raddr = bxt_offset_enter ? bxt_seq_d - cfg_align_i :
                                       bxt_tag_left ? bxt_left_seq_d : bxt_down_seq_q;

  // The left tag is read at offset 0, so its slot is the left point value
  // that loads with it. The timeline leaves reset at offset 0.
  localparam TAG_RE_RST = (OFS_LEFT_TAG == PHASE_ZERO) | (OFS_DOWN_TAG == PHASE_ZERO);
  localparam [EPC_SEQ_W-1:0] TAG_RADDR_RST = (OFS_LEFT_TAG == PHASE_ZERO) ? RST_LEFT_SEQ :
                                             (OFS_DOWN_TAG == PHASE_ZERO) ? RST_DOWN_SEQ : SEQ_ZERO;

  genvar group;
  generate
    for (group = 0; group < EPC_TAG_COPIES; group = group + 1) begin : g_tag_copy
      (* keep *) reg re_q;
      (* keep *) reg [EPC_SEQ_W-1:0] raddr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          re_q    <= TAG_RE_RST;
          raddr_q <= TAG_RADDR_RST;
        end else begin
          re_q    <= bxt_tag_re;
          raddr_q <= bxt_tag_raddr;
        end
      end

      assign bxt_tag_re_o[group]                         = re_q;
      assign bxt_tag_raddr_o[group*EPC_SEQ_W+:EPC_SEQ_W] = raddr_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Consumer copies
  // --------------------------------------------------------------------------
  // Each unit that reads the timeline gets flops of its own, loaded from the
  // lead registers in the same cycle as the points, so no net that leaves the
  // timer drives more than one unit. The keep attribute stops synthesis from
  // merging the copies, and syn/synth.tcl moves it from these registers to
  // their flops.
  (* keep *) reg [EPC_PHASE_W-1:0] bxt_spy_phase_q;
  (* keep *) reg [EPC_BX_W-1:0] bxt_spy_bx_q;
  (* keep *) reg [EPC_PHASE_W-1:0] bxt_aln_read_q;
  (* keep *) reg [EPC_PHASE_W-1:0] bxt_aln_stream_q;
  (* keep *) reg [EPC_PHASE_W-1:0] bxt_aln_check_q;
  (* keep *) reg bxt_aln_odd_q;
  (* keep *) reg [EPC_PHASE_W-1:0] bxt_aln_left_q;
  (* keep *) reg [EPC_PHASE_W-1:0] bxt_cfg_offset_q;
  (* keep *) reg [EPC_BX_W-1:0] bxt_cfg_left_bx_q;
  (* keep *) reg [EPC_SEQ_W-1:0] bxt_cfg_left_seq_q;
  (* keep *) reg [EPC_SEQ_W-1:0] bxt_cfg_down_seq_q;
  (* keep *) reg [EPC_SEQ_W-1:0] bxt_cfg_main_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_spy_phase_q  <= PHASE_ZERO;
      bxt_spy_bx_q     <= {EPC_BX_W{1'b0}};
      bxt_aln_read_q   <= PHASE_ZERO;
      bxt_aln_stream_q <= PHASE_ZERO;
      bxt_aln_check_q  <= PHASE_ZERO;
      bxt_aln_odd_q    <= 1'b0;
      bxt_aln_left_q   <= PHASE_ZERO;
      bxt_cfg_offset_q <= PHASE_ZERO;
    end else begin
      bxt_spy_phase_q  <= bxt_phase_q;
      bxt_spy_bx_q     <= bxt_bx_now;
      bxt_aln_read_q   <= bxt_offset_q;
      bxt_aln_stream_q <= bxt_offset_q;
      bxt_aln_check_q  <= bxt_offset_q;
      bxt_aln_odd_q    <= bxt_offset_q[0];
      bxt_aln_left_q   <= bxt_offset_q;
      bxt_cfg_offset_q <= bxt_offset_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bxt_cfg_left_bx_q  <= RST_LEFT_BX;
      bxt_cfg_left_seq_q <= RST_LEFT_SEQ;
      bxt_cfg_down_seq_q <= RST_DOWN_SEQ;
      bxt_cfg_main_seq_q <= RST_MAIN_SEQ;
    end else if (bxt_start_q) begin
      bxt_cfg_left_bx_q  <= bxt_left_bx_d;
      bxt_cfg_left_seq_q <= bxt_left_seq_d;
      bxt_cfg_down_seq_q <= bxt_down_seq_d;
      bxt_cfg_main_seq_q <= bxt_main_seq_d;
    end
  end

  // receiver copies
  genvar lane;
  generate
    for (lane = 0; lane < RX_COPIES; lane = lane + 1) begin : g_rx_copy
      (* keep *) reg [EPC_PHASE_W-1:0] phase_q;
      (* keep *) reg [EPC_BX_W-1:0] bx_q;
      (* keep *) reg [EPC_PHASE_W-1:0] offset_q;
      (* keep *) reg [EPC_BX_W-1:0] main_bx_q;
      (* keep *) reg [EPC_SEQ_W-1:0] main_seq_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase_q  <= PHASE_ZERO;
          bx_q     <= {EPC_BX_W{1'b0}};
          offset_q <= PHASE_ZERO;
        end else begin
          phase_q  <= bxt_phase_q;
          bx_q     <= bxt_bx_now;
          offset_q <= bxt_offset_q;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          main_bx_q  <= RST_MAIN_BX;
          main_seq_q <= RST_MAIN_SEQ;
        end else if (bxt_start_q) begin
          main_bx_q  <= bxt_main_bx_d;
          main_seq_q <= bxt_main_seq_d;
        end
      end

      assign bxt_rx_phase_o[lane*EPC_PHASE_W+:EPC_PHASE_W]  = phase_q;
      assign bxt_rx_bx_o[lane*EPC_BX_W+:EPC_BX_W]           = bx_q;
      assign bxt_rx_offset_o[lane*EPC_PHASE_W+:EPC_PHASE_W] = offset_q;
      assign bxt_rx_main_bx_o[lane*EPC_BX_W+:EPC_BX_W]      = main_bx_q;
      assign bxt_rx_main_seq_o[lane*EPC_SEQ_W+:EPC_SEQ_W]   = main_seq_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign bxt_phase_o = bxt_spy_phase_q;
  assign bxt_bx_o = bxt_spy_bx_q;
  assign bxt_select_o = bxt_select_q;
  assign bxt_left_bx_o = bxt_left_bx_q;
  assign bxt_left_seq_o = bxt_left_seq_q;
  assign bxt_down_bx_o = bxt_down_bx_q;
  assign bxt_down_seq_o = bxt_down_seq_q;
  assign bxt_main_bx_o = bxt_main_bx_q;
  assign bxt_main_seq_o = bxt_main_seq_q;

  assign bxt_cfg_offset_o = bxt_cfg_offset_q;
  assign bxt_cfg_left_bx_o = bxt_cfg_left_bx_q;
  assign bxt_cfg_left_seq_o = bxt_cfg_left_seq_q;
  assign bxt_cfg_down_seq_o = bxt_cfg_down_seq_q;
  assign bxt_cfg_main_seq_o = bxt_cfg_main_seq_q;

  assign bxt_aln_offsets_o = {bxt_aln_left_q, bxt_aln_check_q, bxt_aln_stream_q, bxt_aln_read_q};
  assign bxt_aln_odd_o = bxt_aln_odd_q;

  assign bxt_disturbed_o = bxt_disturbed_q;
  assign bxt_discard_o = bxt_discard_q;
  assign bxt_restart_o = bxt_restart_out_q;
  assign bxt_bcr_error_o = bxt_bcr_error_out_q;
  assign bxt_synced_o = bxt_synced_out_q;

endmodule
