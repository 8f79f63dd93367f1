// ============================================================================
// epc_cog_unit.sv : position refinement bench with divider sweep
// ============================================================================

// The sweep drives every raw sum from 0 to RAW_MAX with every numerator of
// both cluster modes through the unit at the schedule's pair spacing and
// compares each block against integer division in this file. Outside a sweep
// the unit's inputs come from the bench ports.
module epc_cog_unit (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        sweep_start_i,
    input  logic        mxf_valid_i,
    input  logic [ 1:0] mxf_pair_i,
    input  logic [23:0] mxf_raw_i,
    input  logic [21:0] mxf_dx_i,
    input  logic [21:0] mxf_dy_i,
    input  logic [ 3:0] mxf_epoch_i,
    input  logic [ 1:0] cfg_cluster3_i,
    output logic        cog_valid_o,
    output logic [ 2:0] cog_block_o,
    output logic [ 7:0] cog_pos_o,
    output logic        sweep_busy_o,
    output logic        sweep_done_o,
    output logic [31:0] sweep_items_o,
    output logic [31:0] sweep_blocks_o,
    output logic [31:0] sweep_errors_o,
    output logic [31:0] sweep_clamped_o,
    output logic [31:0] sweep_hash_o,
    output logic [63:0] sweep_first_error_o
);

  // verilog_format: off
  localparam int RAW_MAX   = 2295;
  localparam int LIMIT_2X2 = 510;
  localparam int LIMIT_3X3 = 765;
  localparam int CROSSING  = 10;
  localparam int PAIRS     = 4;
  localparam int LATENCY   = 6;
  localparam int LINE      = LATENCY + 2;
  // verilog_format: on

  typedef struct packed {
    logic        valid;
    logic [2:0]  block;
    logic [7:0]  pos;
    logic        clamped;
    logic [1:0]  mode;
    logic [11:0] raw;
    logic [10:0] dx;
    logic [10:0] dy;
  } expect_t;

  typedef struct {
    int mode;
    int raw;
    int diff;
    bit last;
  } item_t;

  // --------------------------------------------------------------------------
  // Reference rule, sign(N) * floor((2|N| + S) / (2S))
  // --------------------------------------------------------------------------
  function automatic int limit_of(input int mode);
    return mode == 1 ? LIMIT_3X3 : LIMIT_2X2;
  endfunction

  function automatic int span_of(input int mode, input int raw);
    if (raw == 0 || raw > limit_of(mode)) return limit_of(mode);
    return raw;
  endfunction

  function automatic int offset_of(input int numerator, input int raw);
    int magnitude;
    if (raw == 0) return 0;
    magnitude = (2 * (numerator < 0 ? -numerator : numerator) + raw) / (2 * raw);
    return numerator < 0 ? -magnitude : magnitude;
  endfunction

  // the positive end of the 4-bit field is +7
  function automatic logic [3:0] field_of(input int value);
    return 4'(value > 7 ? 7 : value);
  endfunction

  // --------------------------------------------------------------------------
  // Sweep order: mode 0 then 1, raw sum 0 to RAW_MAX, numerator low to high
  // --------------------------------------------------------------------------
  function automatic item_t next_of(input item_t item);
    item_t next;
    next = item;
    next.diff = item.diff + 1;
    if (next.diff > span_of(item.mode, item.raw)) begin
      next.raw = item.raw + 1;
      if (next.raw > RAW_MAX) begin
        next.raw  = 0;
        next.mode = item.mode + 1;
        next.last = next.mode > 1;
      end
      next.diff = -span_of(next.mode, next.raw);
    end
    return next;
  endfunction

  // Y sees the same numerators as X in a rotated order
  function automatic int rotated(input item_t item);
    int span;
    span = span_of(item.mode, item.raw);
    return item.diff >= 0 ? item.diff - span : item.diff + span + 1;
  endfunction

  function automatic expect_t expect_of(input item_t item, input logic [2:0] block);
    expect_t entry;
    int      scale;
    int      x;
    int      y;
    scale         = item.mode == 1 ? 8 : 4;
    x             = offset_of(scale * item.diff, item.raw);
    y             = offset_of(scale * rotated(item), item.raw);
    entry.valid   = 1'b1;
    entry.block   = block;
    entry.pos     = {field_of(y), field_of(x)};
    entry.clamped = 1'((x > 7) || (y > 7));
    entry.mode    = 2'(item.mode);
    entry.raw     = 12'(item.raw);
    entry.dx      = 11'(item.diff);
    entry.dy      = 11'(rotated(item));
    return entry;
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  logic           busy_q;
  logic           done_q;
  item_t          item_q;
  int             phase_q;
  logic    [ 1:0] pair_q;
  logic    [ 3:0] epoch_q;
  logic    [ 3:0] drain_q;
  expect_t        line_q           [LINE];

  logic           drive_valid_q;
  logic    [ 1:0] drive_pair_q;
  logic    [23:0] drive_raw_q;
  logic    [21:0] drive_dx_q;
  logic    [21:0] drive_dy_q;
  logic    [ 3:0] drive_epoch_q;
  logic    [ 1:0] drive_cluster3_q;

  logic    [31:0] items_q;
  logic    [31:0] blocks_q;
  logic    [31:0] errors_q;
  logic    [31:0] clamped_q;
  logic    [31:0] hash_q;
  logic    [63:0] first_error_q;

  item_t          even_item;
  item_t          odd_item;
  item_t          after_item;
  logic           launch;
  logic           odd_real;

  // A pair carries two items of one mode. At the end of a mode the odd block
  // is a raw sum of 0, which must give zero offsets.
  always_comb begin
    even_item = item_q;
    odd_item  = next_of(item_q);
    odd_real  = !odd_item.last && odd_item.mode == even_item.mode;
    if (!odd_real) begin
      odd_item.mode = even_item.mode;
      odd_item.raw  = 0;
      odd_item.diff = 0;
      odd_item.last = 1'b0;
    end
    after_item = odd_real ? next_of(odd_item) : next_of(even_item);
    launch     = busy_q && !item_q.last && phase_q < 2 * PAIRS && phase_q % 2 == 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      done_q        <= 1'b0;
      item_q        <= '{mode: 0, raw: 0, diff: -LIMIT_2X2, last: 1'b0};
      phase_q       <= 0;
      pair_q        <= 2'd0;
      epoch_q       <= 4'd0;
      drain_q       <= 4'd0;
      drive_valid_q <= 1'b0;
      items_q       <= '0;
      blocks_q      <= '0;
      errors_q      <= '0;
      clamped_q     <= '0;
      hash_q        <= '0;
      first_error_q <= '0;
      for (int k = 0; k < LINE; k++) line_q[k] <= '0;
    end else begin
      // expectations move one cycle closer to the output
      for (int k = 0; k + 1 < LINE; k++) line_q[k] <= line_q[k+1];
      line_q[LINE-1] <= '0;

      drive_valid_q  <= 1'b0;
      if (sweep_start_i && !busy_q) begin
        busy_q  <= 1'b1;
        done_q  <= 1'b0;
        phase_q <= 0;
      end else if (busy_q) begin
        phase_q <= phase_q == CROSSING - 1 ? 0 : phase_q + 1;
        if (launch) begin
          drive_valid_q <= 1'b1;
          drive_pair_q <= pair_q;
          drive_epoch_q <= epoch_q;
          drive_raw_q <= {12'(odd_item.raw), 12'(even_item.raw)};
          drive_dx_q <= {11'(odd_item.diff), 11'(even_item.diff)};
          drive_dy_q <= {11'(rotated(odd_item)), 11'(rotated(even_item))};
          // the other bank holds the other mode, so a wrong bank shows
          drive_cluster3_q <= epoch_q[0] ? {1'(even_item.mode), 1'(even_item.mode == 0)} :
              {1'(even_item.mode == 0), 1'(even_item.mode)};
          line_q[LATENCY] <= expect_of(even_item, {pair_q, 1'b0});
          line_q[LATENCY+1] <= expect_of(odd_item, {pair_q, 1'b1});
          items_q <= items_q + 32'd2;
          pair_q <= pair_q + 2'd1;
          if (pair_q == 2'(PAIRS - 1)) epoch_q <= epoch_q + 4'd1;
          item_q <= after_item;
        end
        if (item_q.last) begin
          if (drain_q == 4'(LINE + 1)) begin
            busy_q <= 1'b0;
            done_q <= 1'b1;
          end else begin
            drain_q <= drain_q + 4'd1;
          end
        end
      end

      // every cycle of the sweep is compared, idle ones included
      if (busy_q) begin
        if (line_q[0].valid) begin
          blocks_q <= blocks_q + 32'd1;
          hash_q   <= hash_q * 32'd31 + 32'(cog_pos_o);
          if (line_q[0].clamped) clamped_q <= clamped_q + 32'd1;
        end
        if (cog_valid_o != line_q[0].valid ||
            (line_q[0].valid && (cog_block_o != line_q[0].block || cog_pos_o != line_q[0].pos)))
            begin
          errors_q <= errors_q + 32'd1;
          if (errors_q == 0) begin
            first_error_q <= 64'({
              cog_valid_o,
              cog_block_o,
              cog_pos_o,
              line_q[0].valid,
              line_q[0].block,
              line_q[0].pos,
              line_q[0].mode,
              line_q[0].raw,
              line_q[0].dx,
              line_q[0].dy
            });
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  epc_cog u_cog (
      .clk           (clk),
      .rst_n         (rst_n),
      .mxf_valid_i   (busy_q ? drive_valid_q : mxf_valid_i),
      .mxf_pair_i    (busy_q ? drive_pair_q : mxf_pair_i),
      .mxf_raw_i     (busy_q ? drive_raw_q : mxf_raw_i),
      .mxf_dx_i      (busy_q ? drive_dx_q : mxf_dx_i),
      .mxf_dy_i      (busy_q ? drive_dy_q : mxf_dy_i),
      .mxf_epoch_i   (busy_q ? drive_epoch_q : mxf_epoch_i),
      .cfg_cluster3_i(busy_q ? drive_cluster3_q : cfg_cluster3_i),
      .cog_valid_o   (cog_valid_o),
      .cog_block_o   (cog_block_o),
      .cog_pos_o     (cog_pos_o)
  );

  assign sweep_busy_o        = busy_q;
  assign sweep_done_o        = done_q;
  assign sweep_items_o       = items_q;
  assign sweep_blocks_o      = blocks_q;
  assign sweep_errors_o      = errors_q;
  assign sweep_clamped_o     = clamped_q;
  assign sweep_hash_o        = hash_q;
  assign sweep_first_error_o = first_error_q;

endmodule
