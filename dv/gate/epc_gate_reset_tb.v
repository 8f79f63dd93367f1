// ============================================================================
// epc_gate_reset_tb.v : netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module epc_gate_reset_tb;

  localparam real HALF_PERIOD = 1.25;
  localparam integer RESET_CYCLES = 4;
  localparam integer RELEASE_CYCLES = 2;
  localparam integer CHECK_CYCLES = 400;

  // --------------------------------------------------------------------------
  // Stimulus and design
  // --------------------------------------------------------------------------
  reg          clk;
  reg          rst_n;
  reg  [767:0] phy_data;
  reg  [ 23:0] phy_valid;
  reg          bcr;
  reg          apb_psel;
  reg          apb_penable;
  reg          apb_pwrite;
  reg  [ 15:0] apb_paddr;
  reg  [ 31:0] apb_pwdata;
  reg  [  3:0] apb_pstrb;
  reg  [  2:0] apb_pprot;
  wire [ 31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;
  wire [127:0] out_data;
  wire [  3:0] out_valid;
  wire         irq;

  epc_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (phy_data),
      .phy_valid  (phy_valid),
      .bcr        (bcr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .out_data   (out_data),
      .out_valid  (out_valid),
      .irq        (irq)
  );

  // --------------------------------------------------------------------------
  // Port groups
  // --------------------------------------------------------------------------
  wire    [  6:0] control_ports = {apb_pready, apb_pslverr, out_valid, irq};
  wire    [159:0] data_ports = {apb_prdata, out_data};

  integer         cycle;
  integer         errors;
  integer         unknown_at_start;
  integer         samples;
  integer         leave_cycle;

  task report_unknown;
    input [8*24-1:0] phase;
    begin
      if (^apb_pready === 1'bx) $display("%0s cycle %0d: apb_pready %b", phase, cycle, apb_pready);
      if (^apb_pslverr === 1'bx)
        $display("%0s cycle %0d: apb_pslverr %b", phase, cycle, apb_pslverr);
      if (^out_valid === 1'bx) $display("%0s cycle %0d: out_valid %b", phase, cycle, out_valid);
      if (^irq === 1'bx) $display("%0s cycle %0d: irq %b", phase, cycle, irq);
      if (^apb_prdata === 1'bx) $display("%0s cycle %0d: apb_prdata %h", phase, cycle, apb_prdata);
      if (^out_data === 1'bx) $display("%0s cycle %0d: out_data %h", phase, cycle, out_data);
    end
  endtask

  // Outputs are sampled at the falling edge, half a cycle after they change.
  task check_known;
    input [8*24-1:0] phase;
    begin
      samples = samples + 1;
      if ((^control_ports === 1'bx) || (^data_ports === 1'bx)) begin
        if (errors < 20) report_unknown(phase);
        errors = errors + 1;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Clock
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    unknown_at_start = 0;
    samples = 0;
    rst_n = 1'b1;
    phy_data = {768{1'b0}};
    phy_valid = {24{1'b0}};
    bcr = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 16'h0000;
    apb_pwdata = 32'h0000_0000;
    apb_pstrb = 4'h0;
    apb_pprot = 3'h0;

    // Unknown start
    #(HALF_PERIOD / 2);
    unknown_at_start = (^control_ports === 1'bx) + (^data_ports === 1'bx);
    $display("before reset: control outputs %b, data outputs %0s", control_ports,
             (^data_ports === 1'bx) ? "unknown" : "known");
    if (unknown_at_start == 0) begin
      $display("FAIL: every output is known before reset, so the netlist did not start from X");
      errors = errors + 1;
    end

    // Reset held
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("in reset");
      if (apb_pready !== 1'b0 || out_valid !== 4'h0 || irq !== 1'b0 || out_data !== 128'h0) begin
        $display("FAIL: cycle %0d in reset: apb_pready %b out_valid %b irq %b out_data %h", cycle,
                 apb_pready, out_valid, irq, out_data);
        errors = errors + 1;
      end
    end

    // Release and synchronization
    rst_n = 1'b1;
    repeat (1 + RELEASE_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("releasing");
    end
    leave_cycle = cycle;

    // Out of reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_known("after reset");
    end

    $display("left reset in cycle %0d, %0d samples, %0d failed", leave_cycle, samples, errors);
    $display("control outputs: apb_pready apb_pslverr out_valid[3:0] irq");
    $display("data outputs: apb_prdata[31:0] out_data[127:0]");
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d failed samples", errors);
    end
    $display("PASS: every output known from the first reset cycle on");
    $finish;
  end

endmodule
