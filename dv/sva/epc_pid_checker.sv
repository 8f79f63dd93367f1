// ============================================================================
// epc_pid_checker.sv : crossing result and image alignment checks
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_pid_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        twr_ps_valid_i,
    input logic [11:0] twr_ps_bx_i,
    input logic        pid_valid_s1,
    input logic [ 1:0] pid_pair_s1,
    input logic [ 1:0] pid_mode_s1,
    input logic [11:0] pid_bx_s1,
    input logic        pid_valid_s2,
    input logic [ 1:0] pid_pair_s2,
    input logic [11:0] pid_bx_s2,
    input logic        pid_strobe_next,
    input logic        main_first_i,
    input logic [11:0] main_bx_i,
    input logic [ 3:0] main_epoch_i,
    input logic        main_degraded_i,
    input logic        pid_degraded_s2,
    input logic [ 1:0] pid_par_err_s2,
    input logic        pid_valid_o,
    input logic [11:0] pid_bx_o,
    input logic [ 3:0] pid_epoch_o,
    input logic        pid_degraded_o,
    input logic        pid_parity_err_o
);

  localparam logic [1:0] MODE_ECAL = 2'd0;
  localparam int STROBE_DELAY = 27;
  localparam int PERIOD = 10;
  localparam int REGULAR_RUNS = 5;
  localparam int PAIR0_CYCLE = 11;

  // --------------------------------------------------------------------------
  // Regular crossings
  // --------------------------------------------------------------------------
  // A BCR restarts the crossing phase, so a crossing cut short by it has no
  // complete result. The crossing checks below apply once the last five main
  // stream crossings started exactly ten cycles apart.
  logic [3:0] since_first_q;
  logic [2:0] runs_q;
  wire        regular = runs_q == 3'(REGULAR_RUNS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first_q <= 4'd0;
      runs_q        <= 3'd0;
    end else if (main_first_i) begin
      since_first_q <= 4'd1;
      if (since_first_q != 4'(PERIOD)) runs_q <= 3'd0;
      else if (!regular) runs_q <= runs_q + 3'd1;
    end else begin
      if (since_first_q != 4'hF) since_first_q <= since_first_q + 4'd1;
      if (since_first_q >= 4'(PERIOD)) runs_q <= 3'd0;
    end
  end

  // --------------------------------------------------------------------------
  // Preshower image of the crossing being looked up
  // --------------------------------------------------------------------------
  // The tower unit loads the image and its BX in the cycle before it raises
  // twr_ps_valid, and the PID unit reads the image without a copy. Every
  // lookup must see its own crossing's BX on the image, and no image may be
  // loaded while the pairs of one crossing are being read.
  logic image_seen_q;
  logic reading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_seen_q <= 1'b0;
      reading_q    <= 1'b0;
    end else begin
      if (twr_ps_valid_i) image_seen_q <= 1'b1;
      if (pid_valid_s1 && pid_pair_s1 == 2'd0) reading_q <= 1'b1;
      else if (pid_valid_s1 && pid_pair_s1 == 2'd3) reading_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      regular && pid_valid_s1 && pid_mode_s1 == MODE_ECAL |->
      image_seen_q && twr_ps_bx_i == pid_bx_s1)
  else $error("pid: preshower image belongs to another crossing");

  assert property (@(posedge clk) disable iff (!rst_n) regular && twr_ps_valid_i |-> !reading_q)
  else $error("pid: preshower image reloaded while a crossing was being read");

  // --------------------------------------------------------------------------
  // Crossing completeness
  // --------------------------------------------------------------------------
  // A crossing is complete when pairs 0 to 3 of one BX arrive in order. It
  // stays pending until a strobe takes it.
  logic [1:0] next_pair_q;
  logic [11:0] work_bx_q;
  logic in_order_q;
  logic pending_q;
  wire         pair_in_order = pid_pair_s2 == 2'd0 ||
      (in_order_q && pid_pair_s2 == next_pair_q && pid_bx_s2 == work_bx_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pair_q <= 2'd0;
      work_bx_q   <= 12'd0;
      in_order_q  <= 1'b0;
      pending_q   <= 1'b0;
    end else begin
      if (pid_valid_s2) begin
        next_pair_q <= pid_pair_s2 + 2'd1;
        work_bx_q   <= pid_bx_s2;
        in_order_q  <= pair_in_order;
      end
      if (pid_valid_s2 && pid_pair_s2 == 2'd3 && pair_in_order) pending_q <= 1'b1;
      else if (pid_strobe_next) pending_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) regular && pid_valid_s2 |-> pair_in_order)
  else $error("pid: block pairs of a crossing missing or out of order");

  assert property (@(posedge clk) disable iff (!rst_n) regular && pid_strobe_next |-> pending_q)
  else $error("pid: result strobe before its crossing was complete");

  assert property (@(posedge clk) disable iff (!rst_n)
      regular && pid_valid_s2 && pid_pair_s2 == 2'd3 |-> !pending_q || pid_strobe_next)
  else $error("pid: completed crossing overwritten before its strobe");

  // --------------------------------------------------------------------------
  // Result strobe
  // --------------------------------------------------------------------------
  // The strobe follows the main stream, whose spacing a BCR can break. Its
  // ten-cycle period is checked on the output lanes.
  logic [STROBE_DELAY-1:0] first_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_history_q <= '0;
    else first_history_q <= {first_history_q[STROBE_DELAY-2:0], main_first_i};
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_o == first_history_q[STROBE_DELAY-1])
  else $error("pid: result strobe not exactly %0d cycles after the main stream", STROBE_DELAY);

  // --------------------------------------------------------------------------
  // Result header
  // --------------------------------------------------------------------------
  // Every pair reaches stage 2 in its fixed cycle after an index-0 word, also
  // in a crossing cut short by a restart. The BX ID and epoch of every result,
  // a cut crossing's included, are those of its own index-0 word, and so is
  // its degraded bit unless a pair of the crossing was degraded or met a
  // parity error. In a regular crossing that is exactly the OR of the four.
  logic [16:0] header_history_q[STROBE_DELAY];
  logic        bad_work_q;
  logic        bad_done_q;
  wire         pair_bad = pid_degraded_s2 || pid_par_err_s2 != 2'd0;
  wire         bad_next = pair_bad || (bad_work_q && pid_pair_s2 != 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STROBE_DELAY; stage++) header_history_q[stage] <= '0;
      bad_work_q <= 1'b0;
      bad_done_q <= 1'b0;
    end else begin
      header_history_q[0] <= {main_bx_i, main_epoch_i, main_degraded_i};
      for (int stage = 1; stage < STROBE_DELAY; stage++)
      header_history_q[stage] <= header_history_q[stage-1];
      if (pid_valid_s2) bad_work_q <= bad_next;
      if (pid_valid_s2 && pid_pair_s2 == 2'd3) bad_done_q <= bad_next;
    end
  end

  wire [16:0] own_header = header_history_q[STROBE_DELAY-1];

  a_pair_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_s2 |-> first_history_q[PAIR0_CYCLE+2*pid_pair_s2-1])
  else $error("pid: pair %0d not in its fixed cycle after an index-0 word", pid_pair_s2);

  a_result_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      pid_valid_o |-> {pid_bx_o, pid_epoch_o} == own_header[16:1] &&
      (pid_degraded_o || !own_header[0]))
  else $error("pid: result header BX %0d epoch %0d, its crossing has BX %0d epoch %0d",
              pid_bx_o, pid_epoch_o, own_header[16:5], own_header[4:1]);

  a_result_degraded :
  assert property (@(posedge clk) disable iff (!rst_n)
      regular && pid_valid_o |-> pid_degraded_o == (own_header[0] || bad_done_q))
  else $error("pid: degraded bit %0d of a regular crossing", pid_degraded_o);

  cover property (@(posedge clk) disable iff (!rst_n) pid_parity_err_o);
  cover property (@(posedge clk) disable iff (!rst_n) pid_valid_o && !regular);

endmodule

bind epc_pid epc_pid_checker u_pid_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .twr_ps_valid_i  (twr_ps_valid_i),
    .twr_ps_bx_i     (twr_ps_bx_i),
    .pid_valid_s1    (pid_valid_s1),
    .pid_pair_s1     (pid_pair_s1),
    .pid_mode_s1     (pid_mode_s1),
    .pid_bx_s1       (pid_bx_s1),
    .pid_valid_s2    (pid_valid_s2),
    .pid_pair_s2     (pid_pair_s2),
    .pid_bx_s2       (pid_bx_s2),
    .pid_strobe_next (pid_strobe_next),
    .main_first_i    (main_first_i),
    .main_bx_i       (main_bx_i),
    .main_epoch_i    (main_epoch_i),
    .main_degraded_i (main_degraded_i),
    .pid_degraded_s2 (pid_degraded_s2),
    .pid_par_err_s2  (pid_par_err_s2),
    .pid_valid_o     (pid_valid_o),
    .pid_bx_o        (pid_bx_o),
    .pid_epoch_o     (pid_epoch_o),
    .pid_degraded_o  (pid_degraded_o),
    .pid_parity_err_o(pid_parity_err_o)
);

/* verilator lint_on SYNCASYNCNET */
