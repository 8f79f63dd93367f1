// ============================================================================
// epc_topn_slot.v : threshold search, selection and sort for one slot
// ============================================================================

module epc_topn_slot #(
    parameter integer WIDTH = 128
) (
    input  wire                clk,
    input  wire [   WIDTH-1:0] eligible_i,
    input  wire [10*WIDTH-1:0] search_et_i,
    input  wire [         2:0] search_count_i,
    input  wire [         2:0] select_count_i,
    input  wire [10*WIDTH-1:0] select_et_i,
    input  wire [ 6*WIDTH-1:0] select_addr_i,
    output reg  [        39:0] et_o,
    output reg  [        27:0] index_o,
    output reg  [        23:0] addr_o
);

  `include "epc_defs.vh"

  // Counts up to four are thermometer coded, bit k set when the count is at
  // least k + 1, as in epc_topn_count.
  function automatic [3:0] saturated_sum;
    input [3:0] left;
    input [3:0] right;
    begin
      saturated_sum[0] = left[0] | right[0];
      saturated_sum[1] = left[1] | right[1] | (left[0] & right[0]);
      saturated_sum[2] = left[2] | right[2] | (left[0] & right[1]) | (left[1] & right[0]);
      saturated_sum[3] = left[3] | right[3] | (left[0] & right[2]) | (left[1] & right[1]) |
          (left[2] & right[0]);
    end
  endfunction

  // count at least target, targets above four treated as four
  function automatic reaches;
    input [3:0] count;
    input [2:0] target;
    begin
      case (target)
        3'd0:    reaches = 1'b1;
        3'd1:    reaches = count[0];
        3'd2:    reaches = count[1];
        3'd3:    reaches = count[2];
        default: reaches = count[3];
      endcase
    end
  endfunction

  localparam integer ET_W = EPC_SUM_W;
  localparam integer IDX_W = EPC_SEL_IDX_W;
  localparam integer ADDR_W = EPC_ADDR_W;
  localparam integer WORDS = EPC_SEL_CAND_WORDS;

  integer i;
  integer j;
  integer plane;



  // --------------------------------------------------------------------------
  // Threshold search, bit 9 down to bit 0
  // --------------------------------------------------------------------------
  // Entry ET_W enters the stage of bit 9 and entry 0 leaves the stage of
  // bit 0. ET bit planes are held at bit k * WIDTH.
  wire [(ET_W+1)*WIDTH-1:0] above;
  wire [(ET_W+1)*WIDTH-1:0] tied;

  assign above[ET_W*WIDTH+:WIDTH] = {WIDTH{1'b0}};
  assign tied[ET_W*WIDTH+:WIDTH]  = eligible_i;

  genvar bit_pos;
  generate
    for (bit_pos = ET_W - 1; bit_pos >= 0; bit_pos = bit_pos - 1) begin : g_stage
      epc_topn_stage #(
          .WIDTH(WIDTH)
      ) u_stage (
          .clk     (clk),
          .above_i (above[(bit_pos+1)*WIDTH+:WIDTH]),
          .tied_i  (tied[(bit_pos+1)*WIDTH+:WIDTH]),
          .et_bit_i(search_et_i[bit_pos*WIDTH+:WIDTH]),
          .count_i (search_count_i),
          .above_o (above[bit_pos*WIDTH+:WIDTH]),
          .tied_o  (tied[bit_pos*WIDTH+:WIDTH])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tie selection
  // --------------------------------------------------------------------------
  // A tie is taken while the inputs above the threshold and the ties before
  // it leave a place free.
  wire [  WIDTH-1:0] sel_above_s19 = above[0+:WIDTH];
  wire [  WIDTH-1:0] sel_tied_s19 = tied[0+:WIDTH];
  wire [        3:0] sel_above_count_s19;
  wire [WIDTH*4-5:0] sel_tie_upto_s19;
  wire [WIDTH*4-1:0] sel_tie_prefix_s19 = {sel_tie_upto_s19, 4'b0000};
  reg  [  WIDTH-1:0] sel_chosen_s19;
  reg  [  WIDTH-1:0] sel_chosen_s20;

  epc_topn_count #(
      .WIDTH(WIDTH)
  ) u_above_count (
      .bits_i (sel_above_s19),
      .count_o(sel_above_count_s19)
  );

  // input i counts the ties below it
  epc_topn_prefix #(
      .WIDTH(WIDTH - 1)
  ) u_tie_prefix (
      .bits_i  (sel_tied_s19[WIDTH-2:0]),
      .prefix_o(sel_tie_upto_s19)
  );

  always @* begin
    for (i = 0; i < WIDTH; i = i + 1) begin
      sel_chosen_s19[i] = sel_above_s19[i] |
          (sel_tied_s19[i] & !reaches(
           saturated_sum(sel_tie_prefix_s19[i*4+:4], sel_above_count_s19), select_count_i));
    end
  end

  always @(posedge clk) begin
    sel_chosen_s20 <= sel_chosen_s19;
  end

  // --------------------------------------------------------------------------
  // Rank in address order
  // --------------------------------------------------------------------------
  // Pick bit j * WIDTH + i sends input i to word j.
  wire [    WIDTH*4-5:0] sel_rank_upto_s20;
  wire [    WIDTH*4-1:0] sel_rank_s20 = {sel_rank_upto_s20, 4'b0000};
  reg  [WORDS*WIDTH-1:0] sel_pick_s20;
  reg  [WORDS*WIDTH-1:0] sel_pick_s21;

  epc_topn_prefix #(
      .WIDTH(WIDTH - 1)
  ) u_rank_prefix (
      .bits_i  (sel_chosen_s20[WIDTH-2:0]),
      .prefix_o(sel_rank_upto_s20)
  );

  always @* begin
    for (i = 0; i < WIDTH; i = i + 1) begin
      sel_pick_s20[0*WIDTH+i] = sel_chosen_s20[i] & !sel_rank_s20[i*4];
      sel_pick_s20[1*WIDTH+i] = sel_chosen_s20[i] & sel_rank_s20[i*4] & !sel_rank_s20[i*4+1];
      sel_pick_s20[2*WIDTH+i] = sel_chosen_s20[i] & sel_rank_s20[i*4+1] & !sel_rank_s20[i*4+2];
      sel_pick_s20[3*WIDTH+i] = sel_chosen_s20[i] & sel_rank_s20[i*4+2] & !sel_rank_s20[i*4+3];
    end
  end

  always @(posedge clk) begin
    sel_pick_s21 <= sel_pick_s20;
  end

  // --------------------------------------------------------------------------
  // Extraction
  // --------------------------------------------------------------------------
  // Each word bit is the OR over the inputs of pick AND data bit plane.
  reg [ IDX_W*WIDTH-1:0] sel_index_plane;
  reg [  WORDS*ET_W-1:0] sel_et_s21;
  reg [ WORDS*IDX_W-1:0] sel_index_s21;
  reg [WORDS*ADDR_W-1:0] sel_addr_s21;
  reg [  WORDS*ET_W-1:0] sel_et_s22;
  reg [ WORDS*IDX_W-1:0] sel_index_s22;
  reg [WORDS*ADDR_W-1:0] sel_addr_s22;

  always @* begin
    for (plane = 0; plane < IDX_W; plane = plane + 1) begin
      for (i = 0; i < WIDTH; i = i + 1) sel_index_plane[plane*WIDTH+i] = ((i >> plane) % 2) == 1;
    end

    for (j = 0; j < WORDS; j = j + 1) begin
      for (plane = 0; plane < ET_W; plane = plane + 1)
      sel_et_s21[j*ET_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & select_et_i[plane*WIDTH+:WIDTH]);
      for (plane = 0; plane < IDX_W; plane = plane + 1)
      sel_index_s21[j*IDX_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & sel_index_plane[plane*WIDTH+:WIDTH]);
      for (plane = 0; plane < ADDR_W; plane = plane + 1)
      sel_addr_s21[j*ADDR_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & select_addr_i[plane*WIDTH+:WIDTH]);
    end
  end

  always @(posedge clk) begin
    sel_et_s22    <= sel_et_s21;
    sel_index_s22 <= sel_index_s21;
    sel_addr_s22  <= sel_addr_s21;
  end

  // --------------------------------------------------------------------------
  // Sort into descending ET
  // --------------------------------------------------------------------------
  // Words arrive in address order, so a tie keeps the lower word first. An
  // empty word has ET 0 and every selected input at least 1, so empty words
  // sort last.
  reg [ET_W-1:0] sel_et_mine;
  reg [ET_W-1:0] sel_et_other;
  reg [     1:0] sel_place;

  always @* begin
    et_o    = {WORDS * ET_W{1'b0}};
    index_o = {WORDS * IDX_W{1'b0}};
    addr_o  = {WORDS * ADDR_W{1'b0}};
    for (j = 0; j < WORDS; j = j + 1) begin
      sel_place   = 2'd0;
      sel_et_mine = sel_et_s22[j*ET_W+:ET_W];
      for (i = 0; i < WORDS; i = i + 1) begin
        sel_et_other = sel_et_s22[i*ET_W+:ET_W];
        if ((i < j && sel_et_other >= sel_et_mine) || (i > j && sel_et_other > sel_et_mine))
          sel_place = sel_place + 2'd1;
      end
      et_o[sel_place*ET_W+:ET_W] = et_o[sel_place*ET_W+:ET_W] | sel_et_mine;
      index_o[sel_place*IDX_W+:IDX_W] = index_o[sel_place*IDX_W+:IDX_W] |
          sel_index_s22[j*IDX_W+:IDX_W];
      addr_o[sel_place*ADDR_W+:ADDR_W] = addr_o[sel_place*ADDR_W+:ADDR_W] |
          sel_addr_s22[j*ADDR_W+:ADDR_W];
    end
  end

endmodule
