// ============================================================================
// epc_hcal_lut.v : HCAL match LUT RAMs and APB window port
// ============================================================================

module epc_hcal_lut (
    input  wire         clk,
    input  wire         rst_n,
    // lookups, one row per slot RAM and cycle
    input  wire [  3:0] hcb_lookup_h3,
    input  wire [ 31:0] hcb_lookup_addr_h3,
    output wire [135:0] hcb_lut_data_h4,
    // APB window
    input  wire         cfg_ext_req_i,
    input  wire         cfg_ext_write_i,
    input  wire [ 13:0] cfg_ext_addr_i,
    input  wire         cfg_ext_bank_i,
    input  wire [ 31:0] cfg_ext_wdata_i,
    input  wire [  3:0] cfg_ext_strb_i,
    input  wire         cfg_ext_wr_allow_i,
    input  wire         cfg_ext_parity_inject_i,
    output wire         hcb_ext_ready_o,
    output wire [ 31:0] hcb_ext_rdata_o
);

  `include "epc_defs.vh"
  `include "epc_regs.vh"

  localparam integer SLOTS = EPC_HC_SLOTS;
  localparam integer AW = EPC_HLUT_ADDR_W;
  localparam integer DW = EPC_HLUT_DATA_W;
  localparam integer RW = EPC_HLUT_W;
  localparam integer ROW_W = AW - 1;
  localparam integer HALF_W = DW / 2;
  localparam integer WORD_W = EPC_APB_ADDR_W - 2;
  localparam integer WINDOW_WORD_W = 9;

  localparam [WORD_W-1:0] SHADOW_WORD = EPC_HLUT_SHADOW_BASE[2+:WORD_W];
  localparam [WORD_W-1:0] ACTIVE_WORD = EPC_HLUT_ACTIVE_BASE[2+:WORD_W];

  // window access states
  localparam [2:0] WIN_IDLE = 3'd0;
  localparam [2:0] WIN_READ_DATA = 3'd1;
  localparam [2:0] WIN_MERGE = 3'd2;
  localparam [2:0] WIN_WRITE = 3'd3;
  localparam [2:0] WIN_DONE = 3'd4;

  // --------------------------------------------------------------------------
  // Window decode
  // --------------------------------------------------------------------------
  wire [WINDOW_WORD_W-1:0] win_word = cfg_ext_addr_i[WINDOW_WORD_W-1:0];
  wire [WORD_W-WINDOW_WORD_W-1:0] win_base = cfg_ext_addr_i[WORD_W-1:WINDOW_WORD_W];
  wire win_hit = cfg_ext_req_i && (win_base == SHADOW_WORD[WORD_W-1:WINDOW_WORD_W] ||
                                   win_base == ACTIVE_WORD[WORD_W-1:WINDOW_WORD_W]);
  wire [1:0] win_slot = win_word[ROW_W+:2];
  wire [AW-1:0] win_addr = {cfg_ext_bank_i, win_word[ROW_W-1:0]};
  wire win_full = cfg_ext_strb_i == 4'hF;

  // --------------------------------------------------------------------------
  // Window access sequencer
  // --------------------------------------------------------------------------
  // A lookup always owns its slot's RAM, so the window only takes a cycle in
  // which that RAM has no lookup.
  reg [2:0] win_state_q;
  reg [DW-1:0] win_merged_q;
  wire win_free = ~hcb_lookup_h3[win_slot];

  reg win_ram_read;
  reg win_ram_write;
  reg win_ready;
  reg [2:0] win_state_d;
  reg [DW-1:0] win_merged_d;
  reg [DW-1:0] win_wdata;
  reg [DW-1:0] win_old;
  reg [DW-1:0] win_mask;

  always @(*) begin
    win_mask = {
      {8{cfg_ext_strb_i[3]}}, {8{cfg_ext_strb_i[2]}}, {8{cfg_ext_strb_i[1]}}, {8{cfg_ext_strb_i[0]}}
    };
    win_old = hcb_lut_data_h4[win_slot*RW+:DW];
    win_merged_d = (win_old & ~win_mask) | (cfg_ext_wdata_i & win_mask);

    win_ram_read = 1'b0;
    win_ram_write = 1'b0;
    win_ready = 1'b0;
    win_wdata = cfg_ext_wdata_i;
    win_state_d = win_state_q;

    case (win_state_q)
      WIN_IDLE: begin
        if (win_hit && win_free) begin
          if (cfg_ext_write_i && win_full) begin
            win_ram_write = cfg_ext_wr_allow_i;
            win_ready     = 1'b1;
            win_state_d   = WIN_DONE;
          end else begin
            win_ram_read = 1'b1;
            win_state_d  = cfg_ext_write_i ? WIN_MERGE : WIN_READ_DATA;
          end
        end
      end
      WIN_READ_DATA: begin
        win_ready   = 1'b1;
        win_state_d = WIN_DONE;
      end
      WIN_MERGE: begin
        win_wdata = win_merged_d;
        if (win_free) begin
          win_ram_write = cfg_ext_wr_allow_i;
          win_ready     = 1'b1;
          win_state_d   = WIN_DONE;
        end else begin
          win_state_d = WIN_WRITE;
        end
      end
      WIN_WRITE: begin
        win_wdata = win_merged_q;
        if (win_free) begin
          win_ram_write = cfg_ext_wr_allow_i;
          win_ready     = 1'b1;
          win_state_d   = WIN_DONE;
        end
      end
      WIN_DONE: begin
        if (!cfg_ext_req_i) win_state_d = WIN_IDLE;
      end
      default: win_state_d = WIN_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state_q  <= WIN_IDLE;
      win_merged_q <= {DW{1'b0}};
    end else begin
      win_state_q <= win_state_d;
      if (win_state_q == WIN_MERGE) win_merged_q <= win_merged_d;
    end
  end

  assign hcb_ext_ready_o = win_ready;
  assign hcb_ext_rdata_o = win_old;

  // --------------------------------------------------------------------------
  // Stored row with parity
  // --------------------------------------------------------------------------
  wire [1:0] win_parity = {^win_wdata[HALF_W+:HALF_W], ^win_wdata[0+:HALF_W]} ^
      {2{cfg_ext_parity_inject_i}};
  wire [RW-1:0] win_row = {win_parity, win_wdata};

  // --------------------------------------------------------------------------
  // Slot RAMs and written flags
  // --------------------------------------------------------------------------
  // RAM contents are unknown after reset, so every row has a written flag and
  // an unwritten row reads as zero with good parity.
  wire [SLOTS-1:0] lut_ce;
  wire [SLOTS-1:0] lut_we;
  wire [SLOTS*AW-1:0] lut_addr;

  genvar ram;
  generate
    for (ram = 0; ram < SLOTS; ram = ram + 1) begin : g_slot
      wire lut_win_here = win_slot == ram;
      wire [AW-1:0] lut_ram_addr = lut_addr[ram*AW+:AW];
      wire [RW-1:0] lut_rdata;

      assign lut_ce[ram] = hcb_lookup_h3[ram] | (lut_win_here & (win_ram_read | win_ram_write));
      assign lut_we[ram] = ~hcb_lookup_h3[ram] & lut_win_here & win_ram_write;
      assign lut_addr[ram*AW+:AW] = hcb_lookup_h3[ram] ? hcb_lookup_addr_h3[ram*AW+:AW] : win_addr;

      reg [2**AW-1:0] lut_written_q;
      reg lut_row_written_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lut_written_q     <= {2 ** AW{1'b0}};
          lut_row_written_q <= 1'b0;
        end else begin
          if (lut_we[ram]) lut_written_q[lut_ram_addr] <= 1'b1;
          lut_row_written_q <= lut_written_q[lut_ram_addr];
        end
      end

      epc_ram_1rw #(
          .DEPTH (EPC_HLUT_DEPTH),
          .WIDTH (RW),
          .ADDR_W(AW)
      ) u_ram (
          .clk    (clk),
          .ce_i   (lut_ce[ram]),
          .we_i   (lut_we[ram]),
          .addr_i (lut_ram_addr),
          .wdata_i(win_row),
          .rdata_o(lut_rdata)
      );

      assign hcb_lut_data_h4[ram*RW+:RW] = lut_row_written_q ? lut_rdata : {RW{1'b0}};
    end
  endgenerate

endmodule
