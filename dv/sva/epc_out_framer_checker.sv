// ============================================================================
// epc_out_framer_checker.sv : output frame timing, marker and BX order
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_out_framer_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         bcr_i,
    input logic         synced_i,
    input logic [330:0] timeline_i,
    input logic [  3:0] chip_mode_i,
    input logic [  3:0] pid_epoch_i,
    input logic         pid_valid_i,
    input logic [ 11:0] pid_bx_i,
    input logic         sel_valid_i,
    input logic [ 11:0] sel_bx_i,
    input logic [  3:0] sel_epoch_i,
    input logic [  1:0] halo_start_i,
    input logic [ 23:0] halo_bx_i,
    input logic [  7:0] halo_epoch_i,
    input logic [127:0] out_data_o,
    input logic [  3:0] out_valid_o
);

  localparam int LANES = 4;
  localparam int FRAME_WORDS = 10;
  localparam int START_TO_HEADER = 2;
  localparam int SETTLE = 7 * FRAME_WORDS;
  localparam logic [6:0] MARKER = 7'h59;
  localparam logic [1:0] MODE_SEL = 2'd2;

  // --------------------------------------------------------------------------
  // Frame sources
  // --------------------------------------------------------------------------
  // The maxima and candidate lanes send the particle ID result, or in
  // selector mode the selector result. Both are strobed in the same cycle,
  // and the header is compared with the one that the crossing's mode sends.
  wire          selector = chip_mode_i[pid_epoch_i[0]*2+:2] == MODE_SEL;
  wire          result_start = selector ? sel_valid_i : pid_valid_i;
  wire  [ 11:0] result_bx = selector ? sel_bx_i : pid_bx_i;
  wire  [  3:0] result_epoch = selector ? sel_epoch_i : pid_epoch_i;
  wire  [  3:0] frm_start = {result_start, halo_start_i, result_start};
  wire  [ 47:0] frm_bx = {result_bx, halo_bx_i, result_bx};
  wire  [ 15:0] frm_epoch = {result_epoch, halo_epoch_i, result_epoch};

  // --------------------------------------------------------------------------
  // Steady timeline
  // --------------------------------------------------------------------------
  // A BCR, a new delay, release phase or orbit length moves the timeline, and
  // frames already in flight still leave on the old one. Spacing and BX order
  // are checked once the BX counter is synced and seven crossings have passed
  // without such an event. A shorter orbit reaches the main point at its next
  // load, and that header can leave about six crossings after the write,
  // behind the release wait and the result latency. A BCR moves the timeline
  // three cycles after the pin, so it counts as an event two cycles after it.
  logic [330:0] timeline_q;
  logic [ 6:0] settle_q;
  logic [ 1:0] bcr_pipe_q;
  wire         timeline_event = bcr_pipe_q[1] || timeline_i != timeline_q || !synced_i;
  wire         steady = settle_q == 7'(SETTLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeline_q <= '0;
      settle_q   <= '0;
      bcr_pipe_q <= '0;
    end else begin
      timeline_q <= timeline_i;
      bcr_pipe_q <= {bcr_pipe_q[0], bcr_i};
      if (timeline_event) settle_q <= '0;
      else if (!steady) settle_q <= settle_q + 7'd1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire  [               31:0] word = out_data_o[lane*32+:32];

    // ------------------------------------------------------------------------
    // Frame position, counted from each header
    // ------------------------------------------------------------------------
    logic [START_TO_HEADER-1:0] start_q;
    logic                       started_q;
    logic [                3:0] pos_q;
    logic                       prev_q;
    logic [               11:0] prev_bx_q;
    wire                        header_now = start_q[START_TO_HEADER-1];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        start_q   <= '0;
        started_q <= 1'b0;
        pos_q     <= 4'd0;
        prev_q    <= 1'b0;
        prev_bx_q <= 12'd0;
      end else begin
        start_q <= {start_q[START_TO_HEADER-2:0], frm_start[lane]};
        if (header_now) begin
          started_q <= 1'b1;
          pos_q     <= 4'd1;
          prev_q    <= steady;
          prev_bx_q <= word[24:13];
        end else begin
          if (pos_q != 4'hF) pos_q <= pos_q + 4'd1;
          if (!steady) prev_q <= 1'b0;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Header two cycles after the strobe
    // ------------------------------------------------------------------------
    assert property (@(posedge clk) disable iff (!rst_n)
        frm_start[lane] |-> ##START_TO_HEADER out_valid_o[lane] && word[31:25] == MARKER &&
        word[24:13] == $past(
        frm_bx[lane*12+:12], START_TO_HEADER
    ) && word[3:0] == $past(
        frm_epoch[lane*4+:4], START_TO_HEADER
    ))
    else $error("framer: lane %0d header not two cycles after its strobe", lane);

    // ------------------------------------------------------------------------
    // Valid and CRC word
    // ------------------------------------------------------------------------
    assert property (@(posedge clk) disable iff (!rst_n)
        !started_q && !header_now |-> !out_valid_o[lane] && word == 32'd0)
    else $error("framer: lane %0d active before its first frame", lane);

    assert property (@(posedge clk) disable iff (!rst_n) started_q |-> out_valid_o[lane])
    else $error("framer: lane %0d valid dropped after the first frame", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        started_q && !header_now && pos_q == 4'(FRAME_WORDS - 1) |-> word[31:16] == 16'd0)
    else $error("framer: lane %0d CRC word upper half not zero", lane);

    // ------------------------------------------------------------------------
    // Steady spacing and BX order
    // ------------------------------------------------------------------------
    assert property (@(posedge clk) disable iff (!rst_n)
        steady && prev_q |-> header_now == (pos_q == 4'(FRAME_WORDS)))
    else $error("framer: lane %0d headers not exactly %0d cycles apart", lane, FRAME_WORDS);

    assert property (@(posedge clk) disable iff (!rst_n)
        steady && prev_q && header_now |->
        word[24:13] == prev_bx_q + 12'd1 || word[24:13] == 12'd0)
    else $error("framer: lane %0d BX does not follow the previous frame", lane);

    cover property (@(posedge clk) disable iff (!rst_n) steady && prev_q && header_now);
  end

endmodule

bind epc_top epc_out_framer_checker u_out_framer_checker (
    .clk         (clk),
    .rst_n       (rst_out_framer_n),
    .bcr_i       (bcr),
    .synced_i    (bxt_synced),
    .timeline_i  ({cfg_release_phase, cfg_h_left, cfg_h_down, cfg_align, cfg_orbit_copies}),
    .chip_mode_i (cfg_chip_mode),
    .pid_epoch_i (pid_epoch),
    .pid_valid_i (pid_valid),
    .pid_bx_i    (pid_bx),
    .sel_valid_i (sel_valid),
    .sel_bx_i    (sel_bx),
    .sel_epoch_i (sel_epoch),
    .halo_start_i({hal_left_valid, hal_down_valid}),
    .halo_bx_i   ({hal_left_bx, hal_down_bx}),
    .halo_epoch_i({hal_left_epoch, hal_down_epoch}),
    .out_data_o  (out_data),
    .out_valid_o (out_valid)
);

/* verilator lint_on SYNCASYNCNET */
