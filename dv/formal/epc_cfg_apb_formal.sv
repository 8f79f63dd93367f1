// ============================================================================
// epc_cfg_apb_formal.sv : APB slave handshake, errors and window waits
// ============================================================================

module epc_cfg_apb_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [15:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    input logic [ 3:0] apb_pstrb_i,
    input logic [31:0] cfg_set_rdata_i,
    input logic [31:0] cfg_bank_rdata_i,
    input logic        cfg_armed_i,
    input logic        cfg_shadow_free_i,
    input logic        cfg_commit_fire_i,
    input logic [11:0] cfg_orbit_len_i,
    input logic [11:0] cfg_bcr_offset_i,
    input logic [11:0] cfg_commit_bx_i,
    input logic        cfg_active_bank_i,
    input logic        ext_ready_i,
    input logic [31:0] ext_rdata_i,
    input logic        ext_err_i
);

  // --------------------------------------------------------------------------
  // Requester
  // --------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  wire         setup_phase = apb_psel_i && !apb_penable_i;
  wire         access_phase = apb_psel_i && apb_penable_i;

  logic        past_valid_q;
  logic        past_setup_q;
  logic        past_waiting_q;
  logic        past_done_q;
  logic        past_write_q;
  logic [15:0] past_addr_q;
  logic [31:0] past_wdata_q;
  logic [ 3:0] past_strb_q;

  always_comb begin
    assume (rst_n == !init_q);
    if (init_q) assume (!apb_psel_i);
    assume (!apb_penable_i || apb_psel_i);
    if (access_phase) assume (past_valid_q && (past_setup_q || past_waiting_q));
    if (past_valid_q && (past_setup_q || past_waiting_q)) begin
      assume (access_phase && apb_pwrite_i == past_write_q && apb_paddr_i == past_addr_q &&
              apb_pwdata_i == past_wdata_q && apb_pstrb_i == past_strb_q);
    end
  end

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [13:0] rd_addr;
  logic        wr_en;
  logic        wr_fired;
  logic [13:0] wr_addr;
  logic [31:0] wr_data;
  logic [31:0] wr_bits;
  logic [ 3:0] wr_strb;
  logic        ext_req;
  logic        ext_write;
  logic [13:0] ext_addr;
  logic        ext_bank;
  logic [31:0] ext_wdata;
  logic [ 3:0] ext_strb;
  logic        ext_wr_allow;
  logic        hlut_written;

  epc_cfg_apb u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_prdata_o      (prdata),
      .apb_pready_o      (pready),
      .apb_pslverr_o     (pslverr),
      .cfg_rd_addr_o     (rd_addr),
      .cfg_set_rdata_i   (cfg_set_rdata_i),
      .cfg_bank_rdata_i  (cfg_bank_rdata_i),
      .cfg_armed_i       (cfg_armed_i),
      .cfg_shadow_free_i (cfg_shadow_free_i),
      .cfg_commit_fire_i (cfg_commit_fire_i),
      .cfg_orbit_len_i   (cfg_orbit_len_i),
      .cfg_bcr_offset_i  (cfg_bcr_offset_i),
      .cfg_commit_bx_i   (cfg_commit_bx_i),
      .cfg_active_bank_i (cfg_active_bank_i),
      .cfg_wr_en_o       (wr_en),
      .cfg_wr_fired_o    (wr_fired),
      .cfg_wr_addr_o     (wr_addr),
      .cfg_wr_data_o     (wr_data),
      .cfg_wr_bits_o     (wr_bits),
      .cfg_wr_strb_o     (wr_strb),
      .cfg_ext_req_o     (ext_req),
      .cfg_ext_write_o   (ext_write),
      .cfg_ext_addr_o    (ext_addr),
      .cfg_ext_bank_o    (ext_bank),
      .cfg_ext_wdata_o   (ext_wdata),
      .cfg_ext_strb_o    (ext_strb),
      .cfg_ext_wr_allow_o(ext_wr_allow),
      .cfg_hlut_written_o(hlut_written),
      .ext_ready_i       (ext_ready_i),
      .ext_rdata_i       (ext_rdata_i),
      .ext_err_i         (ext_err_i)
  );

  // --------------------------------------------------------------------------
  // Address map of the specification
  // --------------------------------------------------------------------------
  localparam logic [13:0] WORD_CONTROL = 14'h0002;
  localparam logic [13:0] WORD_COMMIT_BX = 14'h0004;
  localparam logic [13:0] WORD_DELAY = 14'h0007;

  // CONTROL with ARM refused by a firing commit is dropped by the setup unit
  wire wr_taken = wr_en && !wr_fired;
  wire [15:0] word_addr = {apb_paddr_i[15:2], 2'b00};
  wire in_shadow_bank = word_addr >= 16'h1000 && word_addr < 16'h1400;
  wire in_active_bank = word_addr >= 16'h2000 && word_addr < 16'h2400;
  wire in_hlut_shadow = word_addr >= 16'h4000 && word_addr < 16'h4800;
  wire in_hlut_active = word_addr >= 16'h6000 && word_addr < 16'h6800;
  wire spy_writable = word_addr == 16'h0040 || word_addr == 16'h0044 || word_addr == 16'h0048 ||
                      word_addr == 16'h004C || word_addr == 16'h0050 || word_addr == 16'h0058 ||
                      word_addr == 16'h005C || word_addr == 16'h0080 ||
                      word_addr == 16'h0084 || (word_addr >= 16'h0060 && word_addr < 16'h0080);
  wire spy_read_only = word_addr == 16'h0054 || (word_addr >= 16'h00A0 && word_addr < 16'h00C0);
  wire window_wait = in_hlut_shadow || (in_hlut_active && !apb_pwrite_i) || spy_writable ||
                     (spy_read_only && !apb_pwrite_i);
  wire read_only = word_addr == 16'h0000 || word_addr == 16'h0004 || word_addr == 16'h000C ||
                   in_active_bank;

  // --------------------------------------------------------------------------
  // Access tracking
  // --------------------------------------------------------------------------
  logic [1:0] access_cycle_q;
  logic past_ext_req_q;
  logic past_ext_ready_q;
  logic past_ext_write_q;
  logic [13:0] past_ext_addr_q;
  logic past_ext_bank_q;
  logic [31:0] past_ext_wdata_q;
  logic [3:0] past_ext_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      access_cycle_q <= 2'd0;
    end else begin
      past_valid_q <= 1'b1;
      if (!access_phase || pready) access_cycle_q <= 2'd0;
      else if (access_cycle_q != 2'd3) access_cycle_q <= access_cycle_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    past_setup_q     <= setup_phase;
    past_waiting_q   <= access_phase && !pready;
    past_done_q      <= access_phase && pready;
    past_write_q     <= apb_pwrite_i;
    past_addr_q      <= apb_paddr_i;
    past_wdata_q     <= apb_pwdata_i;
    past_strb_q      <= apb_pstrb_i;
    past_ext_req_q   <= ext_req;
    past_ext_ready_q <= ext_ready_i;
    past_ext_write_q <= ext_write;
    past_ext_addr_q  <= ext_addr;
    past_ext_bank_q  <= ext_bank;
    past_ext_wdata_q <= ext_wdata;
    past_ext_strb_q  <= ext_strb;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // handshake
      a_error_with_ready : assert (!pslverr || pready);
      a_ready_in_access : assert (!pready || access_phase);
      a_first_cycle_waits : assert (!(access_phase && access_cycle_q == 2'd0) || !pready);
      if (access_phase && access_cycle_q == 2'd1) begin
        a_one_wait_state : assert (pready == !window_wait);
        a_window_request : assert (ext_req == window_wait);
      end
      a_refused_read_zero :
      assert (!(pready && pslverr && !apb_pwrite_i && !window_wait) || prdata == 32'd0);
      a_read_only_refused : assert (!(pready && apb_pwrite_i && read_only) || pslverr);

      // external window
      a_window_in_access : assert (!ext_req || (access_phase && access_cycle_q != 2'd0));
      a_window_hlut_bank : assert (!hlut_written || (!cfg_armed_i && cfg_shadow_free_i));

      // writes
      a_write_completes : assert (!wr_taken || (pready && !pslverr && apb_pwrite_i));
      a_fired_refused : assert (!(pready && wr_fired) || pslverr);
      a_fired_control : assert (!wr_fired || wr_addr == WORD_CONTROL);
      a_shadow_free : assert (!(wr_en && in_shadow_bank) || (!cfg_armed_i && cfg_shadow_free_i));
      a_arm_free :
      assert (!(wr_taken && wr_addr == WORD_CONTROL && wr_bits[0]) ||
                           (cfg_shadow_free_i && !cfg_commit_fire_i));
      a_commit_bx_idle : assert (!(wr_en && wr_addr == WORD_COMMIT_BX) || !cfg_armed_i);
      a_delay_free :
      assert (!(wr_en && wr_addr == WORD_DELAY) || (!cfg_armed_i && cfg_shadow_free_i));
    end

    if (rst_n && past_valid_q && past_ext_req_q) begin
      if (past_ext_ready_q) begin
        a_window_done : assert (pready && !ext_req);
      end else begin
        a_window_held :
        assert (ext_req && !pready && ext_write == past_ext_write_q &&
                                ext_addr == past_ext_addr_q && ext_bank == past_ext_bank_q &&
                                ext_wdata == past_ext_wdata_q && ext_strb == past_ext_strb_q);
      end
    end
  end

  // shadow write and window transfer completed
  always_comb begin
    if (rst_n) c_shadow_write : cover (wr_en && in_shadow_bank);
    if (rst_n) c_arm_fired : cover (pready && wr_en && wr_fired);
    if (rst_n && past_valid_q) begin
      c_window_done : cover (past_ext_req_q && past_ext_ready_q && pready && !pslverr);
    end
  end

endmodule
