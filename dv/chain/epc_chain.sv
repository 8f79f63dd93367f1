// ============================================================================
// epc_chain.sv : four ECAL chips, one HCAL chip and a selector
// ============================================================================

module epc_chain (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         bcr,
    // link delays in cycles, one byte per link, held from before reset
    input  logic [103:0] link_delay,
    // PHY lanes not fed by another chip
    input  logic [767:0] phy_a_data,
    input  logic [ 23:0] phy_a_valid,
    input  logic [767:0] phy_b_data,
    input  logic [ 23:0] phy_b_valid,
    input  logic [767:0] phy_c_data,
    input  logic [ 23:0] phy_c_valid,
    input  logic [767:0] phy_d_data,
    input  logic [ 23:0] phy_d_valid,
    input  logic [767:0] phy_hcal_data,
    input  logic [ 23:0] phy_hcal_valid,
    input  logic [767:0] phy_sel_data,
    input  logic [ 23:0] phy_sel_valid,
    // shared APB4 bus, chip picked by apb_chip
    input  logic [  2:0] apb_chip,
    input  logic         apb_psel,
    input  logic         apb_penable,
    input  logic         apb_pwrite,
    input  logic [ 15:0] apb_paddr,
    input  logic [ 31:0] apb_pwdata,
    input  logic [  3:0] apb_pstrb,
    input  logic [  2:0] apb_pprot,
    output logic [ 31:0] apb_prdata,
    output logic         apb_pready,
    output logic         apb_pslverr,
    // selector output lanes and interrupts
    output logic [127:0] sel_out_data,
    output logic [  3:0] sel_out_valid,
    output logic [  5:0] irq
);

  // --------------------------------------------------------------------------
  // Chip numbers on the APB bus
  // --------------------------------------------------------------------------
  localparam logic [2:0] CHIP_A = 3'd0;
  localparam logic [2:0] CHIP_B = 3'd1;
  localparam logic [2:0] CHIP_C = 3'd2;
  localparam logic [2:0] CHIP_D = 3'd3;
  localparam logic [2:0] CHIP_HCAL = 3'd4;
  localparam logic [2:0] CHIP_SEL = 3'd5;

  // --------------------------------------------------------------------------
  // Chip pins
  // --------------------------------------------------------------------------
  logic [767:0] chip_a_phy_data;
  logic [ 23:0] chip_a_phy_valid;
  logic [127:0] chip_a_out_data;
  logic [  3:0] chip_a_out_valid;
  logic [ 31:0] chip_a_prdata;
  logic         chip_a_pready;
  logic         chip_a_pslverr;
  logic         chip_a_psel;
  logic         chip_a_penable;

  logic [767:0] chip_b_phy_data;
  logic [ 23:0] chip_b_phy_valid;
  logic [127:0] chip_b_out_data;
  logic [  3:0] chip_b_out_valid;
  logic [ 31:0] chip_b_prdata;
  logic         chip_b_pready;
  logic         chip_b_pslverr;
  logic         chip_b_psel;
  logic         chip_b_penable;

  logic [767:0] chip_c_phy_data;
  logic [ 23:0] chip_c_phy_valid;
  logic [127:0] chip_c_out_data;
  logic [  3:0] chip_c_out_valid;
  logic [ 31:0] chip_c_prdata;
  logic         chip_c_pready;
  logic         chip_c_pslverr;
  logic         chip_c_psel;
  logic         chip_c_penable;

  logic [767:0] chip_d_phy_data;
  logic [ 23:0] chip_d_phy_valid;
  logic [127:0] chip_d_out_data;
  logic [  3:0] chip_d_out_valid;
  logic [ 31:0] chip_d_prdata;
  logic         chip_d_pready;
  logic         chip_d_pslverr;
  logic         chip_d_psel;
  logic         chip_d_penable;

  logic [767:0] chip_hcal_phy_data;
  logic [ 23:0] chip_hcal_phy_valid;
  logic [127:0] chip_hcal_out_data;
  logic [  3:0] chip_hcal_out_valid;
  logic [ 31:0] chip_hcal_prdata;
  logic         chip_hcal_pready;
  logic         chip_hcal_pslverr;
  logic         chip_hcal_psel;
  logic         chip_hcal_penable;

  logic [767:0] chip_sel_phy_data;
  logic [ 23:0] chip_sel_phy_valid;
  logic [127:0] chip_sel_out_data;
  logic [  3:0] chip_sel_out_valid;
  logic [ 31:0] chip_sel_prdata;
  logic         chip_sel_pready;
  logic         chip_sel_pslverr;
  logic         chip_sel_psel;
  logic         chip_sel_penable;

  // --------------------------------------------------------------------------
  // Links
  // --------------------------------------------------------------------------
  logic [ 31:0] link_c_down_data;
  logic         link_c_down_valid;
  logic [ 31:0] link_d_down_data;
  logic         link_d_down_valid;
  logic [ 31:0] link_b_left_data;
  logic         link_b_left_valid;
  logic [ 31:0] link_d_left_data;
  logic         link_d_left_valid;
  logic [ 31:0] link_a_unerased_data;
  logic         link_a_unerased_valid;
  logic [ 31:0] link_b_unerased_data;
  logic         link_b_unerased_valid;
  logic [ 31:0] link_c_unerased_data;
  logic         link_c_unerased_valid;
  logic [ 31:0] link_d_unerased_data;
  logic         link_d_unerased_valid;
  logic [ 31:0] link_a_maxima_data;
  logic         link_a_maxima_valid;
  logic [ 31:0] link_b_maxima_data;
  logic         link_b_maxima_valid;
  logic [ 31:0] link_c_maxima_data;
  logic         link_c_maxima_valid;
  logic [ 31:0] link_d_maxima_data;
  logic         link_d_maxima_valid;
  logic [ 31:0] link_hcal_maxima_data;
  logic         link_hcal_maxima_valid;

  epc_chain_link u_link_c_down (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*0+:7]),
      .link_data_i (chip_c_out_data[32*1+:32]),
      .link_valid_i(chip_c_out_valid[1]),
      .link_data_o (link_c_down_data),
      .link_valid_o(link_c_down_valid)
  );

  epc_chain_link u_link_d_down (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*1+:7]),
      .link_data_i (chip_d_out_data[32*1+:32]),
      .link_valid_i(chip_d_out_valid[1]),
      .link_data_o (link_d_down_data),
      .link_valid_o(link_d_down_valid)
  );

  epc_chain_link u_link_b_left (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*2+:7]),
      .link_data_i (chip_b_out_data[32*2+:32]),
      .link_valid_i(chip_b_out_valid[2]),
      .link_data_o (link_b_left_data),
      .link_valid_o(link_b_left_valid)
  );

  epc_chain_link u_link_d_left (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*3+:7]),
      .link_data_i (chip_d_out_data[32*2+:32]),
      .link_valid_i(chip_d_out_valid[2]),
      .link_data_o (link_d_left_data),
      .link_valid_o(link_d_left_valid)
  );

  epc_chain_link u_link_a_unerased (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*4+:7]),
      .link_data_i (chip_a_out_data[32*3+:32]),
      .link_valid_i(chip_a_out_valid[3]),
      .link_data_o (link_a_unerased_data),
      .link_valid_o(link_a_unerased_valid)
  );

  epc_chain_link u_link_b_unerased (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*5+:7]),
      .link_data_i (chip_b_out_data[32*3+:32]),
      .link_valid_i(chip_b_out_valid[3]),
      .link_data_o (link_b_unerased_data),
      .link_valid_o(link_b_unerased_valid)
  );

  epc_chain_link u_link_c_unerased (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*6+:7]),
      .link_data_i (chip_c_out_data[32*3+:32]),
      .link_valid_i(chip_c_out_valid[3]),
      .link_data_o (link_c_unerased_data),
      .link_valid_o(link_c_unerased_valid)
  );

  epc_chain_link u_link_d_unerased (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*7+:7]),
      .link_data_i (chip_d_out_data[32*3+:32]),
      .link_valid_i(chip_d_out_valid[3]),
      .link_data_o (link_d_unerased_data),
      .link_valid_o(link_d_unerased_valid)
  );

  epc_chain_link u_link_a_maxima (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*8+:7]),
      .link_data_i (chip_a_out_data[32*0+:32]),
      .link_valid_i(chip_a_out_valid[0]),
      .link_data_o (link_a_maxima_data),
      .link_valid_o(link_a_maxima_valid)
  );

  epc_chain_link u_link_b_maxima (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*9+:7]),
      .link_data_i (chip_b_out_data[32*0+:32]),
      .link_valid_i(chip_b_out_valid[0]),
      .link_data_o (link_b_maxima_data),
      .link_valid_o(link_b_maxima_valid)
  );

  epc_chain_link u_link_c_maxima (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*10+:7]),
      .link_data_i (chip_c_out_data[32*0+:32]),
      .link_valid_i(chip_c_out_valid[0]),
      .link_data_o (link_c_maxima_data),
      .link_valid_o(link_c_maxima_valid)
  );

  epc_chain_link u_link_d_maxima (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*11+:7]),
      .link_data_i (chip_d_out_data[32*0+:32]),
      .link_valid_i(chip_d_out_valid[0]),
      .link_data_o (link_d_maxima_data),
      .link_valid_o(link_d_maxima_valid)
  );

  epc_chain_link u_link_hcal_maxima (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_delay_i(link_delay[8*12+:7]),
      .link_data_i (chip_hcal_out_data[32*0+:32]),
      .link_valid_i(chip_hcal_out_valid[0]),
      .link_data_o (link_hcal_maxima_data),
      .link_valid_o(link_hcal_maxima_valid)
  );

  // --------------------------------------------------------------------------
  // Lane inputs, linked lanes override the PHY ports
  // --------------------------------------------------------------------------
  always_comb begin
    chip_a_phy_data = phy_a_data;
    chip_a_phy_valid = phy_a_valid;
    chip_a_phy_data[32*16+:32] = link_c_down_data;
    chip_a_phy_valid[16] = link_c_down_valid;
    chip_a_phy_data[32*17+:32] = link_b_left_data;
    chip_a_phy_valid[17] = link_b_left_valid;
  end

  always_comb begin
    chip_b_phy_data = phy_b_data;
    chip_b_phy_valid = phy_b_valid;
    chip_b_phy_data[32*16+:32] = link_d_down_data;
    chip_b_phy_valid[16] = link_d_down_valid;
  end

  always_comb begin
    chip_c_phy_data = phy_c_data;
    chip_c_phy_valid = phy_c_valid;
    chip_c_phy_data[32*17+:32] = link_d_left_data;
    chip_c_phy_valid[17] = link_d_left_valid;
  end

  always_comb begin
    chip_d_phy_data  = phy_d_data;
    chip_d_phy_valid = phy_d_valid;
  end

  always_comb begin
    chip_hcal_phy_data = phy_hcal_data;
    chip_hcal_phy_valid = phy_hcal_valid;
    chip_hcal_phy_data[32*18+:32] = link_a_unerased_data;
    chip_hcal_phy_valid[18] = link_a_unerased_valid;
    chip_hcal_phy_data[32*19+:32] = link_b_unerased_data;
    chip_hcal_phy_valid[19] = link_b_unerased_valid;
    chip_hcal_phy_data[32*20+:32] = link_c_unerased_data;
    chip_hcal_phy_valid[20] = link_c_unerased_valid;
    chip_hcal_phy_data[32*21+:32] = link_d_unerased_data;
    chip_hcal_phy_valid[21] = link_d_unerased_valid;
  end

  always_comb begin
    chip_sel_phy_data = phy_sel_data;
    chip_sel_phy_valid = phy_sel_valid;
    chip_sel_phy_data[32*0+:32] = link_a_maxima_data;
    chip_sel_phy_valid[0] = link_a_maxima_valid;
    chip_sel_phy_data[32*1+:32] = link_b_maxima_data;
    chip_sel_phy_valid[1] = link_b_maxima_valid;
    chip_sel_phy_data[32*2+:32] = link_c_maxima_data;
    chip_sel_phy_valid[2] = link_c_maxima_valid;
    chip_sel_phy_data[32*3+:32] = link_d_maxima_data;
    chip_sel_phy_valid[3] = link_d_maxima_valid;
    chip_sel_phy_data[32*4+:32] = link_hcal_maxima_data;
    chip_sel_phy_valid[4] = link_hcal_maxima_valid;
  end

  // --------------------------------------------------------------------------
  // APB select and read-back
  // --------------------------------------------------------------------------
  // Each chip sees penable only with its own psel, as the bound APB checker
  // of every chip requires.
  assign chip_a_psel = apb_psel && apb_chip == CHIP_A;
  assign chip_a_penable = apb_penable && chip_a_psel;
  assign chip_b_psel = apb_psel && apb_chip == CHIP_B;
  assign chip_b_penable = apb_penable && chip_b_psel;
  assign chip_c_psel = apb_psel && apb_chip == CHIP_C;
  assign chip_c_penable = apb_penable && chip_c_psel;
  assign chip_d_psel = apb_psel && apb_chip == CHIP_D;
  assign chip_d_penable = apb_penable && chip_d_psel;
  assign chip_hcal_psel = apb_psel && apb_chip == CHIP_HCAL;
  assign chip_hcal_penable = apb_penable && chip_hcal_psel;
  assign chip_sel_psel = apb_psel && apb_chip == CHIP_SEL;
  assign chip_sel_penable = apb_penable && chip_sel_psel;

  always_comb begin
    case (apb_chip)
      CHIP_A: begin
        apb_prdata  = chip_a_prdata;
        apb_pready  = chip_a_pready;
        apb_pslverr = chip_a_pslverr;
      end
      CHIP_B: begin
        apb_prdata  = chip_b_prdata;
        apb_pready  = chip_b_pready;
        apb_pslverr = chip_b_pslverr;
      end
      CHIP_C: begin
        apb_prdata  = chip_c_prdata;
        apb_pready  = chip_c_pready;
        apb_pslverr = chip_c_pslverr;
      end
      CHIP_D: begin
        apb_prdata  = chip_d_prdata;
        apb_pready  = chip_d_pready;
        apb_pslverr = chip_d_pslverr;
      end
      CHIP_HCAL: begin
        apb_prdata  = chip_hcal_prdata;
        apb_pready  = chip_hcal_pready;
        apb_pslverr = chip_hcal_pslverr;
      end
      CHIP_SEL: begin
        apb_prdata  = chip_sel_prdata;
        apb_pready  = chip_sel_pready;
        apb_pslverr = chip_sel_pslverr;
      end
      default: begin
        apb_prdata  = '0;
        apb_pready  = 1'b1;
        apb_pslverr = 1'b1;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Chips
  // --------------------------------------------------------------------------
  epc_top u_chip_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (chip_a_phy_data),
      .phy_valid  (chip_a_phy_valid),
      .bcr        (bcr),
      .apb_psel   (chip_a_psel),
      .apb_penable(chip_a_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (chip_a_prdata),
      .apb_pready (chip_a_pready),
      .apb_pslverr(chip_a_pslverr),
      .out_data   (chip_a_out_data),
      .out_valid  (chip_a_out_valid),
      .irq        (irq[CHIP_A])
  );

  epc_top u_chip_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (chip_b_phy_data),
      .phy_valid  (chip_b_phy_valid),
      .bcr        (bcr),
      .apb_psel   (chip_b_psel),
      .apb_penable(chip_b_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (chip_b_prdata),
      .apb_pready (chip_b_pready),
      .apb_pslverr(chip_b_pslverr),
      .out_data   (chip_b_out_data),
      .out_valid  (chip_b_out_valid),
      .irq        (irq[CHIP_B])
  );

  epc_top u_chip_c (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (chip_c_phy_data),
      .phy_valid  (chip_c_phy_valid),
      .bcr        (bcr),
      .apb_psel   (chip_c_psel),
      .apb_penable(chip_c_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (chip_c_prdata),
      .apb_pready (chip_c_pready),
      .apb_pslverr(chip_c_pslverr),
      .out_data   (chip_c_out_data),
      .out_valid  (chip_c_out_valid),
      .irq        (irq[CHIP_C])
  );

  epc_top u_chip_d (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (chip_d_phy_data),
      .phy_valid  (chip_d_phy_valid),
      .bcr        (bcr),
      .apb_psel   (chip_d_psel),
      .apb_penable(chip_d_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (chip_d_prdata),
      .apb_pready (chip_d_pready),
      .apb_pslverr(chip_d_pslverr),
      .out_data   (chip_d_out_data),
      .out_valid  (chip_d_out_valid),
      .irq        (irq[CHIP_D])
  );

  epc_top u_chip_hcal (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (chip_hcal_phy_data),
      .phy_valid  (chip_hcal_phy_valid),
      .bcr        (bcr),
      .apb_psel   (chip_hcal_psel),
      .apb_penable(chip_hcal_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (chip_hcal_prdata),
      .apb_pready (chip_hcal_pready),
      .apb_pslverr(chip_hcal_pslverr),
      .out_data   (chip_hcal_out_data),
      .out_valid  (chip_hcal_out_valid),
      .irq        (irq[CHIP_HCAL])
  );

  epc_top u_chip_sel (
      .clk        (clk),
      .rst_n      (rst_n),
      .phy_data   (chip_sel_phy_data),
      .phy_valid  (chip_sel_phy_valid),
      .bcr        (bcr),
      .apb_psel   (chip_sel_psel),
      .apb_penable(chip_sel_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (chip_sel_prdata),
      .apb_pready (chip_sel_pready),
      .apb_pslverr(chip_sel_pslverr),
      .out_data   (chip_sel_out_data),
      .out_valid  (chip_sel_out_valid),
      .irq        (irq[CHIP_SEL])
  );

  assign sel_out_data  = chip_sel_out_data;
  assign sel_out_valid = chip_sel_out_valid;

endmodule
