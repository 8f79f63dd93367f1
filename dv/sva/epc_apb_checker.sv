// ============================================================================
// epc_apb_checker.sv : APB4 handshake checks on epc_cfg
// ============================================================================

module epc_apb_checker (
    input logic        clk,
    // Assertions sample the reset that the design uses asynchronously.
    /* verilator lint_off SYNCASYNCNET */
    input logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire setup_phase = psel && !penable;
  wire access_phase = psel && penable;
  wire in_transfer = psel && !(penable && pready);

  // --------------------------------------------------------------------------
  // Requester side
  // --------------------------------------------------------------------------
  a_enable_needs_select :
  assert property (penable |-> psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (setup_phase |=> access_phase)
  else $error("setup phase not followed by access phase");

  a_access_held :
  assert property (access_phase && !pready |=> access_phase)
  else $error("access phase abandoned before pready");

  a_enable_drops :
  assert property (access_phase && pready |=> !penable)
  else $error("penable held after the last access cycle");

  a_control_stable :
  assert property (in_transfer |=> $stable(paddr) && $stable(pwrite) && $stable(pprot))
  else $error("address or control changed during a transfer");

  a_write_data_stable :
  assert property (in_transfer && pwrite |=> $stable(pwdata) && $stable(pstrb))
  else $error("write data or strobes changed during a transfer");

  // --------------------------------------------------------------------------
  // Completer side
  // --------------------------------------------------------------------------
  // Accesses to the HCAL match LUT window wait for a free RAM cycle, except a
  // write to the active view, which is refused at once.
  localparam logic [15:0] HLUT_SHADOW = 16'h4000;
  localparam logic [15:0] HLUT_ACTIVE = 16'h6000;
  localparam logic [15:0] HLUT_SIZE = 16'h0800;
  localparam int WINDOW_WAIT_LIMIT = 40;

  wire in_shadow_window = paddr >= HLUT_SHADOW && paddr < HLUT_SHADOW + HLUT_SIZE;
  wire in_active_window = paddr >= HLUT_ACTIVE && paddr < HLUT_ACTIVE + HLUT_SIZE;
  wire window_wait = in_shadow_window || (in_active_window && !pwrite);

  // Spy and monitor registers answer through the same window port, so every
  // access to them takes two wait states, except a write to a read-only one.
  localparam logic [15:0] SPY_DATA0 = 16'h0060;
  localparam logic [15:0] MON_COUNT0 = 16'h00A0;
  wire [15:0] word_addr = {paddr[15:2], 2'b00};
  wire spy_writable = word_addr inside {16'h0040, 16'h0044, 16'h0048, 16'h004C, 16'h0050,
                                        16'h0058, 16'h005C, 16'h0080, 16'h0084} ||
                      (word_addr >= SPY_DATA0 && word_addr < SPY_DATA0 + 16'h0020);
  wire spy_read_only = word_addr == 16'h0054 ||
                       (word_addr >= MON_COUNT0 && word_addr < MON_COUNT0 + 16'h0020);
  wire spy_wait = spy_writable || (spy_read_only && !pwrite);

  a_one_wait_state :
  assert property (setup_phase && !window_wait && !spy_wait |=> !pready ##1 pready)
  else $error("access did not take exactly one wait state");

  a_spy_two_waits :
  assert property (setup_phase && spy_wait |=> !pready ##1 !pready ##1 pready)
  else $error("spy or monitor access did not take exactly two wait states");

  a_window_two_waits :
  assert property (setup_phase && window_wait |=> !pready ##1 !pready)
  else $error("window access completed with fewer than two wait states");

  logic [5:0] wait_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_count_q <= '0;
    else if (!access_phase || pready) wait_count_q <= '0;
    else if (wait_count_q != '1) wait_count_q <= wait_count_q + 6'd1;
  end

  a_window_progress :
  assert property (access_phase |-> wait_count_q < 6'(WINDOW_WAIT_LIMIT))
  else $error("window access waited %0d cycles", WINDOW_WAIT_LIMIT);

  a_ready_in_access :
  assert property (pready |-> access_phase)
  else $error("pready outside the access phase");

  a_error_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  a_error_reads_zero :
  assert property (pready && pslverr && !pwrite |-> prdata == 32'd0)
  else $error("refused read returned nonzero data");

  // Checked in reset as well, from the second edge on. A reset that is low
  // from time 0 has no falling edge in simulation, so the flops keep their
  // random initial state until the first clock edge applies it.
  logic edge_seen_q;

  initial edge_seen_q = 1'b0;

  always @(posedge clk) edge_seen_q <= 1'b1;

  a_ready_low_in_reset :
  assert property (disable iff (!edge_seen_q) !rst_n |-> !pready)
  else $error("pready high in reset");

endmodule

bind epc_cfg epc_apb_checker u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb_psel_i),
    .penable(apb_penable_i),
    .pwrite (apb_pwrite_i),
    .paddr  (apb_paddr_i),
    .pwdata (apb_pwdata_i),
    .pstrb  (apb_pstrb_i),
    .pprot  (apb_pprot_i),
    .prdata (apb_prdata_o),
    .pready (apb_pready_o),
    .pslverr(apb_pslverr_o)
);
