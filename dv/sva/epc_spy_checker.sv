// ============================================================================
// epc_spy_checker.sv : spy RAM port discipline and capture window
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_spy_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       spy_capture_q,
    input logic       spy_playing_q,
    input logic       spy_triggered_q,
    input logic       spy_trig_hit,
    input logic       spy_capture_start,
    input logic [7:0] spy_post_q,
    input logic [7:0] spy_cap_row_q,
    input logic [7:0] spy_end_q,
    input logic       spy_cap_we_s1,
    input logic [7:0] spy_cap_row_s1,
    input logic       spy_play_read,
    input logic       spy_load_s1,
    input logic       spy_store_s1,
    input logic [3:0] spy_ram_ce,
    input logic [3:0] spy_ram_we,
    input logic       spy_req_i,
    input logic       spy_ready_o
);

  // --------------------------------------------------------------------------
  // RAM ports
  // --------------------------------------------------------------------------
  wire staging = spy_load_s1 || spy_store_s1;

  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(spy_cap_we_s1) + 32'(spy_play_read) + 32'(staging) <= 1)
  else $error("spy: two users of the RAMs in one cycle");

  a_staging_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      staging |-> !spy_capture_q && !spy_playing_q && !spy_cap_we_s1)
  else $error("spy: staging access during capture or playback");

  a_load_store_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(spy_load_s1 && spy_store_s1))
  else $error("spy: row load and store in one cycle");

  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (spy_ram_we & ~spy_ram_ce) == 4'd0)
  else $error("spy: write without chip enable");

  a_capture_writes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_cap_we_s1 |-> spy_ram_we == 4'hF)
  else $error("spy: capture cycle not written to every RAM");

  a_play_reads_inputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_play_read |-> spy_ram_ce == 4'h7 && spy_ram_we == 4'h0)
  else $error("spy: playback read not on the three input RAMs");

  a_modes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(spy_capture_q && spy_playing_q))
  else $error("spy: capture and playback together");

  // --------------------------------------------------------------------------
  // Capture window
  // --------------------------------------------------------------------------
  logic       seen_q;
  logic [7:0] post_at_trigger_q;
  logic [8:0] after_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q            <= 1'b0;
      post_at_trigger_q <= '0;
      after_q           <= '0;
    end else if (spy_capture_start) begin
      seen_q  <= 1'b0;
      after_q <= '0;
    end else if (spy_trig_hit) begin
      seen_q            <= 1'b1;
      post_at_trigger_q <= spy_post_q;
      after_q           <= '0;
    end else if (spy_capture_q && seen_q) begin
      after_q <= after_q + 9'd1;
    end
  end

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_cap_we_s1 && $past(spy_cap_we_s1) |-> spy_cap_row_s1 == $past(spy_cap_row_s1) + 8'd1)
  else $error("spy: capture rows not consecutive");

  a_window_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      spy_capture_q && seen_q |-> after_q < 9'(post_at_trigger_q))
  else $error("spy: capture ran past the window");

  a_stop_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(spy_triggered_q) |-> !spy_capture_q && after_q == 9'(post_at_trigger_q))
  else $error("spy: capture stopped after %0d cycles, not %0d", after_q, post_at_trigger_q);

  a_end_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(spy_triggered_q) |-> spy_end_q == $past(spy_cap_row_q))
  else $error("spy: END is not the last captured row");

  // --------------------------------------------------------------------------
  // Window handshake
  // --------------------------------------------------------------------------
  a_ready_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) spy_ready_o == spy_req_i)
  else $error("spy: request not answered in its first cycle");

endmodule

bind epc_spy epc_spy_checker u_spy_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .spy_capture_q    (spy_capture_q),
    .spy_playing_q    (spy_playing_q),
    .spy_triggered_q  (spy_triggered_q),
    .spy_trig_hit     (spy_trig_hit),
    .spy_capture_start(spy_capture_start),
    .spy_post_q       (spy_post_q),
    .spy_cap_row_q    (spy_cap_row_q),
    .spy_end_q        (spy_end_q),
    .spy_cap_we_s1    (spy_cap_we_s1),
    .spy_cap_row_s1   (spy_cap_row_s1),
    .spy_play_read    (spy_play_read),
    .spy_load_s1      (spy_load_s1),
    .spy_store_s1     (spy_store_s1),
    .spy_ram_ce       (spy_ram_ce),
    .spy_ram_we       (spy_ram_we),
    .spy_req_i        (spy_req_i),
    .spy_ready_o      (spy_ready_o)
);

/* verilator lint_on SYNCASYNCNET */
