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
    input  wire [ 8*WIDTH-1:0] select_pos_i,
    output reg  [        39:0] et_o,
    output reg  [        27:0] index_o,
    output reg  [        23:0] addr_o,
    output reg  [        31:0] pos_o
);

  `include "epc_defs.vh"


  localparam integer ET_W = EPC_SUM_W;
  localparam integer IDX_W = EPC_SEL_IDX_W;
  localparam integer ADDR_W = EPC_ADDR_W;
  localparam integer POS_W = EPC_MAX_POS_W;
  localparam integer WORDS = EPC_SEL_CAND_WORDS;

  integer i;
  integer j;
  integer k;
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
  // it leave a place free. Counts are thermometer planes as in
  // epc_topn_count, and a prefix shifted up by one counts the bits below.
  wire [  WIDTH-1:0] sel_above_s19 = above[0+:WIDTH];
  wire [  WIDTH-1:0] sel_tied_s19 = tied[0+:WIDTH];
  wire [        3:0] sel_above_count_s19;
  wire [WIDTH*4-1:0] sel_tie_prefix_s19;
  reg  [WIDTH*4-1:0] sel_before_s19;
  reg  [  WIDTH-1:0] sel_full_s19;
  reg  [  WIDTH-1:0] sel_chosen_s19;
  reg  [  WIDTH-1:0] sel_chosen_s20;

  epc_topn_count #(
      .WIDTH(WIDTH)
  ) u_above_count (
      .bits_i (sel_above_s19),
      .count_o(sel_above_count_s19)
  );

  epc_topn_prefix #(
      .WIDTH(WIDTH)
  ) u_tie_prefix (
      .bits_i  (sel_tied_s19),
      .prefix_o(sel_tie_prefix_s19)
  );

  // places used before each input, the ties below it plus the inputs above
  always @* begin
    for (k = 0; k < 4; k = k + 1)
    sel_before_s19[k*WIDTH+:WIDTH] = sel_tie_prefix_s19[k*WIDTH+:WIDTH] << 1;
    sel_before_s19[3*WIDTH+:WIDTH] = sel_before_s19[3*WIDTH+:WIDTH] |
        ({WIDTH{sel_above_count_s19[0]}} & sel_before_s19[2*WIDTH+:WIDTH]) |
        ({WIDTH{sel_above_count_s19[1]}} & sel_before_s19[1*WIDTH+:WIDTH]) |
        ({WIDTH{sel_above_count_s19[2]}} & sel_before_s19[0*WIDTH+:WIDTH]) |
        {WIDTH{sel_above_count_s19[3]}};
    sel_before_s19[2*WIDTH+:WIDTH] = sel_before_s19[2*WIDTH+:WIDTH] |
        ({WIDTH{sel_above_count_s19[0]}} & sel_before_s19[1*WIDTH+:WIDTH]) |
        ({WIDTH{sel_above_count_s19[1]}} & sel_before_s19[0*WIDTH+:WIDTH]) |
        {WIDTH{sel_above_count_s19[2]}};
    sel_before_s19[1*WIDTH+:WIDTH] = sel_before_s19[1*WIDTH+:WIDTH] |
        ({WIDTH{sel_above_count_s19[0]}} & sel_before_s19[0*WIDTH+:WIDTH]) |
        {WIDTH{sel_above_count_s19[1]}};
    sel_before_s19[0*WIDTH+:WIDTH] = sel_before_s19[0*WIDTH+:WIDTH] |
        {WIDTH{sel_above_count_s19[0]}};

    case (select_count_i)
      3'd0:    sel_full_s19 = {WIDTH{1'b1}};
      3'd1:    sel_full_s19 = sel_before_s19[0*WIDTH+:WIDTH];
      3'd2:    sel_full_s19 = sel_before_s19[1*WIDTH+:WIDTH];
      3'd3:    sel_full_s19 = sel_before_s19[2*WIDTH+:WIDTH];
      default: sel_full_s19 = sel_before_s19[3*WIDTH+:WIDTH];
    endcase

    sel_chosen_s19 = sel_above_s19 | (sel_tied_s19 & ~sel_full_s19);
  end

  always @(posedge clk) begin
    sel_chosen_s20 <= sel_chosen_s19;
  end

  // --------------------------------------------------------------------------
  // Rank in address order
  // --------------------------------------------------------------------------
  // Pick bit j * WIDTH + i sends input i to word j.
  wire [    WIDTH*4-1:0] sel_rank_prefix_s20;
  reg  [    WIDTH*4-1:0] sel_rank_s20;
  reg  [WORDS*WIDTH-1:0] sel_pick_s20;
  reg  [WORDS*WIDTH-1:0] sel_pick_s21;

  epc_topn_prefix #(
      .WIDTH(WIDTH)
  ) u_rank_prefix (
      .bits_i  (sel_chosen_s20),
      .prefix_o(sel_rank_prefix_s20)
  );

  always @* begin
    for (k = 0; k < 4; k = k + 1)
    sel_rank_s20[k*WIDTH+:WIDTH] = sel_rank_prefix_s20[k*WIDTH+:WIDTH] << 1;
    sel_pick_s20[0*WIDTH+:WIDTH] = sel_chosen_s20 & ~sel_rank_s20[0*WIDTH+:WIDTH];
    sel_pick_s20[1*WIDTH+:WIDTH] = sel_chosen_s20 & sel_rank_s20[0*WIDTH+:WIDTH] &
        ~sel_rank_s20[1*WIDTH+:WIDTH];
    sel_pick_s20[2*WIDTH+:WIDTH] = sel_chosen_s20 & sel_rank_s20[1*WIDTH+:WIDTH] &
        ~sel_rank_s20[2*WIDTH+:WIDTH];
    sel_pick_s20[3*WIDTH+:WIDTH] = sel_chosen_s20 & sel_rank_s20[2*WIDTH+:WIDTH] &
        ~sel_rank_s20[3*WIDTH+:WIDTH];
  end

  always @(posedge clk) begin
    sel_pick_s21 <= sel_pick_s20;
  end

  // --------------------------------------------------------------------------
  // Extraction
  // --------------------------------------------------------------------------
  // Each word bit is the OR over the inputs of pick AND data bit plane.
  function automatic [IDX_W*WIDTH-1:0] index_planes;
    input integer width;
    integer bit_num;
    integer entry;
    begin
      index_planes = {IDX_W * WIDTH{1'b0}};
      for (bit_num = 0; bit_num < IDX_W; bit_num = bit_num + 1)
      for (entry = 0; entry < width; entry = entry + 1)
      index_planes[bit_num*WIDTH+entry] = ((entry >> bit_num) % 2) == 1;
    end
  endfunction

  localparam [IDX_W*WIDTH-1:0] INDEX_PLANE = index_planes(WIDTH);

  reg [  WORDS*ET_W-1:0] sel_et_s21;
  reg [ WORDS*IDX_W-1:0] sel_index_s21;
  reg [WORDS*ADDR_W-1:0] sel_addr_s21;
  reg [ WORDS*POS_W-1:0] sel_pos_s21;
  reg [  WORDS*ET_W-1:0] sel_et_s22;
  reg [ WORDS*IDX_W-1:0] sel_index_s22;
  reg [WORDS*ADDR_W-1:0] sel_addr_s22;
  reg [ WORDS*POS_W-1:0] sel_pos_s22;

  always @* begin
    for (j = 0; j < WORDS; j = j + 1) begin
      for (plane = 0; plane < ET_W; plane = plane + 1)
      sel_et_s21[j*ET_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & select_et_i[plane*WIDTH+:WIDTH]);
      for (plane = 0; plane < IDX_W; plane = plane + 1)
      sel_index_s21[j*IDX_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & INDEX_PLANE[plane*WIDTH+:WIDTH]);
      for (plane = 0; plane < ADDR_W; plane = plane + 1)
      sel_addr_s21[j*ADDR_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & select_addr_i[plane*WIDTH+:WIDTH]);
      for (plane = 0; plane < POS_W; plane = plane + 1)
      sel_pos_s21[j*POS_W+plane] = |(sel_pick_s21[j*WIDTH+:WIDTH] & select_pos_i[plane*WIDTH+:WIDTH]);
    end
  end

  always @(posedge clk) begin
    sel_et_s22    <= sel_et_s21;
    sel_index_s22 <= sel_index_s21;
    sel_addr_s22  <= sel_addr_s21;
    sel_pos_s22   <= sel_pos_s21;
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
    pos_o   = {WORDS * POS_W{1'b0}};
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
      pos_o[sel_place*POS_W+:POS_W] = pos_o[sel_place*POS_W+:POS_W] | sel_pos_s22[j*POS_W+:POS_W];
    end
  end

endmodule
