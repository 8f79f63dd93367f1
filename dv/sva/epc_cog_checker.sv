// ============================================================================
// epc_cog_checker.sv : position refinement timing and offsets
// ============================================================================

// disable iff samples the asynchronous reset, which Verilator reports as a
// synchronous use of the reset net.
/* verilator lint_off SYNCASYNCNET */

module epc_cog_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        mxf_valid_i,
    input logic [ 1:0] mxf_pair_i,
    input logic [23:0] mxf_raw_i,
    input logic [21:0] mxf_dx_i,
    input logic [21:0] mxf_dy_i,
    input logic        mxf_bank_i,
    input logic [ 1:0] cfg_cluster3_i,
    input logic        cog_valid_o,
    input logic [ 2:0] cog_block_o,
    input logic [ 7:0] cog_pos_o
);

  // block 2p leaves six cycles after its pair, block 2p + 1 one cycle later
  localparam int EVEN_DELAY = 6;
  localparam int ODD_DELAY = EVEN_DELAY + 1;

  // --------------------------------------------------------------------------
  // Reference offsets, sign(N) * floor((2|N| + S) / (2S))
  // --------------------------------------------------------------------------
  // The divider is exact while 2|N| / S stays below 32, which holds for
  // every cluster, whose |N| is at most 8S. There the offsets must follow
  // the rule held to -8 to +7. Beyond it only their sign is checked.
  function automatic logic exact(input logic [10:0] diff, input logic [11:0] raw,
                                 input logic mode3);
    int magnitude;
    magnitude = diff[10] ? -int'($signed(diff)) : int'(diff);
    return (mode3 ? 8 : 4) * magnitude < 16 * int'(raw);
  endfunction

  function automatic logic [3:0] offset_of(input logic [10:0] diff, input logic [11:0] raw,
                                           input logic mode3);
    int numerator;
    int magnitude;
    int value;
    if (raw == 12'd0) return 4'd0;
    numerator = (mode3 ? 8 : 4) * int'($signed(diff));
    magnitude = (2 * (numerator < 0 ? -numerator : numerator) + int'(raw)) / (2 * int'(raw));
    value = numerator < 0 ? -magnitude : magnitude;
    if (value > 7) value = 7;
    if (value < -8) value = -8;
    return 4'(value);
  endfunction

  function automatic logic sign_ok(input logic [3:0] offset, input logic [10:0] diff);
    return offset == 4'd0 || (offset[3] == diff[10] && diff != 11'd0);
  endfunction

  wire        mode3 = cfg_cluster3_i[mxf_bank_i];
  wire [11:0] raw_even = mxf_raw_i[11:0];
  wire [11:0] raw_odd = mxf_raw_i[23:12];
  wire [10:0] dx_even = mxf_dx_i[10:0];
  wire [10:0] dx_odd = mxf_dx_i[21:11];
  wire [10:0] dy_even = mxf_dy_i[10:0];
  wire [10:0] dy_odd = mxf_dy_i[21:11];

  wire        exact_even = exact(dx_even, raw_even, mode3) && exact(dy_even, raw_even, mode3);
  wire        exact_odd = exact(dx_odd, raw_odd, mode3) && exact(dy_odd, raw_odd, mode3);
  wire [ 7:0] pos_even = {offset_of(dy_even, raw_even, mode3), offset_of(dx_even, raw_even, mode3)};
  wire [ 7:0] pos_odd = {offset_of(dy_odd, raw_odd, mode3), offset_of(dx_odd, raw_odd, mode3)};
  wire [ 3:0] pos_x = cog_pos_o[3:0];
  wire [ 3:0] pos_y = cog_pos_o[7:4];

  // --------------------------------------------------------------------------
  // Pair spacing
  // --------------------------------------------------------------------------
  // The pairs of a crossing come two cycles apart, and a restart starts the
  // next crossing with its first row group, so two pairs never meet.
  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) mxf_valid_i |=> !mxf_valid_i)
  else $error("cog: block pairs in consecutive cycles");

  // --------------------------------------------------------------------------
  // Block timing
  // --------------------------------------------------------------------------
  a_even_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      mxf_valid_i |-> ##EVEN_DELAY cog_valid_o && cog_block_o == {$past(
      mxf_pair_i, EVEN_DELAY
  ), 1'b0})
  else $error("cog: even block missing or late");

  a_odd_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      mxf_valid_i |-> ##ODD_DELAY cog_valid_o && cog_block_o == {$past(
      mxf_pair_i, ODD_DELAY
  ), 1'b1})
  else $error("cog: odd block missing or late");

  a_no_extra_block :
  assert property (@(posedge clk) disable iff (!rst_n) cog_valid_o |-> (!cog_block_o[0] && $past(
      mxf_valid_i, EVEN_DELAY
  )) || (cog_block_o[0] && $past(
      mxf_valid_i, ODD_DELAY
  )))
  else $error("cog: block without its pair");

  // --------------------------------------------------------------------------
  // Block order, 0 to 7 within a crossing
  // --------------------------------------------------------------------------
  logic       seen_q;
  logic [2:0] last_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= 1'b0;
      last_block_q <= 3'd0;
    end else if (cog_valid_o) begin
      seen_q       <= 1'b1;
      last_block_q <= cog_block_o;
    end
  end

  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cog_valid_o && cog_block_o != 3'd0 |-> seen_q && last_block_q == cog_block_o - 3'd1)
  else $error("cog: blocks out of order");

  // --------------------------------------------------------------------------
  // Offsets
  // --------------------------------------------------------------------------
  a_zero_raw_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      mxf_valid_i && raw_even == 12'd0 |-> ##EVEN_DELAY cog_pos_o == 8'd0)
  else $error("cog: nonzero offsets for raw sum 0");

  a_zero_raw_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      mxf_valid_i && raw_odd == 12'd0 |-> ##ODD_DELAY cog_pos_o == 8'd0)
  else $error("cog: nonzero offsets for raw sum 0");

  // the sign follows the numerator for every input
  logic [21:0] dx_history_q[1:ODD_DELAY];
  logic [21:0] dy_history_q[1:ODD_DELAY];

  always_ff @(posedge clk) begin
    dx_history_q[1] <= mxf_dx_i;
    dy_history_q[1] <= mxf_dy_i;
    for (int k = 2; k <= ODD_DELAY; k++) begin
      dx_history_q[k] <= dx_history_q[k-1];
      dy_history_q[k] <= dy_history_q[k-1];
    end
  end

  wire [10:0] dx_out = cog_block_o[0] ? dx_history_q[ODD_DELAY][21:11] :
      dx_history_q[EVEN_DELAY][10:0];
  wire [10:0] dy_out = cog_block_o[0] ? dy_history_q[ODD_DELAY][21:11] :
      dy_history_q[EVEN_DELAY][10:0];

  a_sign :
  assert property (@(posedge clk) disable iff (!rst_n) cog_valid_o |-> sign_ok(
      pos_x, dx_out
  ) && sign_ok(
      pos_y, dy_out
  ))
  else $error("cog: offset sign differs from its numerator");

  a_value_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      mxf_valid_i && exact_even |-> ##EVEN_DELAY cog_pos_o == $past(
      pos_even, EVEN_DELAY
  ))
  else $error("cog: even block offsets differ from the rounding rule");

  a_value_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      mxf_valid_i && exact_odd |-> ##ODD_DELAY cog_pos_o == $past(
      pos_odd, ODD_DELAY
  ))
  else $error("cog: odd block offsets differ from the rounding rule");

endmodule

bind epc_cog epc_cog_checker u_cog_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .mxf_valid_i   (mxf_valid_i),
    .mxf_pair_i    (mxf_pair_i),
    .mxf_raw_i     (mxf_raw_i),
    .mxf_dx_i      (mxf_dx_i),
    .mxf_dy_i      (mxf_dy_i),
    .mxf_bank_i    (mxf_epoch_i[0]),
    .cfg_cluster3_i(cfg_cluster3_i),
    .cog_valid_o   (cog_valid_o),
    .cog_block_o   (cog_block_o),
    .cog_pos_o     (cog_pos_o)
);

/* verilator lint_on SYNCASYNCNET */
