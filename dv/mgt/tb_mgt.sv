// Management testbench, with its own register model
`timescale 1ns / 1ps
module tb_mgt;

  localparam COUNTERS = 26;
  localparam PRBS_LANES = 20;
  localparam TCM_COUNTERS = 14;
  localparam TCM_FIRST = COUNTERS + PRBS_LANES;
  localparam ALL_COUNTERS = TCM_FIRST + TCM_COUNTERS;
  localparam LEVELS = 6;

  // offsets and fields, typed in from the register map
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_VERSION = 12'h004;
  localparam [11:0] R_CTRL = 12'h010;
  localparam [11:0] R_LOF_THR = 12'h014;
  localparam [11:0] R_LOM_THR = 12'h018;
  localparam [11:0] R_MISMATCH = 12'h01C;
  localparam [11:0] R_TX_AID = 12'h020;
  localparam [11:0] R_RX_AID = 12'h024;
  localparam [11:0] R_CMD = 12'h030;
  localparam [11:0] R_INJECT = 12'h034;
  localparam [11:0] R_KEY0 = 12'h040;
  localparam [11:0] R_LOAD_CTR_LO = 12'h060;
  localparam [11:0] R_LOAD_CTR_HI = 12'h064;
  localparam [11:0] R_STATUS = 12'h070;
  localparam [11:0] R_LANE_LOCK = 12'h074;
  localparam [11:0] R_ALARM = 12'h080;
  localparam [11:0] R_IRQ_EN = 12'h084;
  localparam [11:0] R_CNT0 = 12'h100;
  localparam [11:0] R_PRBS0 = 12'h180;
  localparam [11:0] R_VAL0 = 12'h1E0;
  localparam [11:0] R_TCM_CTRL1 = 12'h200;
  localparam [11:0] R_SM_TTI_CTRL = 12'h218;
  localparam [11:0] R_PM_TTI_CTRL = 12'h21C;
  localparam [11:0] R_TTI_ADDR = 12'h220;
  localparam [11:0] R_TTI_WDATA = 12'h224;
  localparam [11:0] R_TTI_RDATA = 12'h228;
  localparam [11:0] R_TTI_STATUS = 12'h22C;
  localparam [11:0] R_TCM_STATUS1 = 12'h230;
  localparam [11:0] R_DM_RESULT1 = 12'h250;
  localparam [11:0] R_TTI_ALARM = 12'h270;
  localparam [11:0] R_TTI_IRQ_EN = 12'h274;
  localparam [11:0] R_TCM_IRQ_EN = 12'h278;
  localparam [11:0] R_TCM_ALARM1 = 12'h280;
  localparam [11:0] R_TCM_CNT0 = 12'h300;

  localparam [31:0] CMD_SNAPSHOT = 32'h1;
  localparam [31:0] CMD_SNAPSHOT_CLEAR = 32'h2;
  localparam [31:0] CMD_KEY_LOAD = 32'h4;
  localparam [31:0] CMD_ZEROIZE = 32'h8;
  localparam [31:0] CMD_DIR_RX = 32'h100;
  localparam [31:0] CMD_SLOT1 = 32'h200;
  localparam [31:0] CMD_TTI_WRITE = 32'h10;
  localparam [31:0] CMD_TTI_READ = 32'h20;
  localparam [31:0] CMD_TTI_VALIDATE = 32'h40;
  localparam [31:0] CMD_TTI_INVALIDATE = 32'h80;
  localparam [31:0] CMD_DM_START = 32'h400;
  localparam INJ_BITS = 19;

  localparam ST_CMD_BUSY = 20;
  localparam ST_CFG_BUSY = 21;
  localparam ST_DP_READY = 22;
  localparam ST_TX_SLOT_DRAIN = 23;

  localparam AL_LOF = 2;
  localparam AL_SKEW_ERR = 10;
  localparam AL_FAS_ERR = 12;
  localparam AL_VERD_LOST = 18;

  // clocks with unrelated phase
  localparam real PCLK_PERIOD = 10.0;
  reg clk = 1'b0;
  reg pclk = 1'b0;
  always #1.1765 clk = ~clk;
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    #(0.1 + 0.37 * (seed % 27));
    forever #(PCLK_PERIOD / 2) pclk = ~pclk;
  end

  // resets released inside the block as the top does it
  reg rst_n_ext = 1'b1;
  reg presetn_ext = 1'b1;

  // real falling edges, so the asynchronous resets also clear a random start state
  initial begin
    #0.05;
    rst_n_ext   = 1'b0;
    presetn_ext = 1'b0;
  end
  wire rst_n;
  wire presetn;

  kd_rst_sync u_rst_dp (
      .clk        (clk),
      .rst_n_async(rst_n_ext),
      .rst_n_sync (rst_n)
  );

  kd_rst_sync u_rst_mg (
      .clk        (pclk),
      .rst_n_async(presetn_ext),
      .rst_n_sync (presetn)
  );

  // APB
  reg                 psel = 1'b0;
  reg                 penable = 1'b0;
  reg                 pwrite = 1'b0;
  reg  [        11:0] paddr = '0;
  reg  [        31:0] pwdata = '0;
  reg  [         3:0] pstrb = 4'hF;
  reg  [         2:0] pprot = 3'b000;
  wire [        31:0] prdata;
  wire                pready;
  wire                pslverr;
  wire                irq;

  // datapath side
  wire                cfg_secure;
  wire                cfg_ais_on_fail;
  wire                cfg_fec_corr_en;
  wire                cfg_prbs_gen_en;
  wire                cfg_prbs_chk_en;
  wire                cfg_lpbk_ne;
  wire                cfg_lpbk_fe;
  wire                cfg_tx_slot;
  wire [        31:0] cfg_tx_aid;
  wire [        31:0] cfg_rx_aid;
  wire [        15:0] cfg_lof_set;
  wire [        15:0] cfg_lof_clr;
  wire [        15:0] cfg_lom_set;
  wire [        15:0] cfg_lom_clr;
  wire [         3:0] cfg_mismatch_limit;
  wire                key_ld_tx;
  wire                key_ld_rx;
  wire                key_ld_slot;
  wire [       255:0] key_ld_key;
  wire [        63:0] key_ld_ctr;
  wire                zeroize;
  wire [INJ_BITS-1:0] inj;
  wire                dp_hold;

  reg  [        19:0] st_lane_lock = '0;
  reg  [        19:0] st_bits = 20'h1;
  reg  [         1:0] st_in_use = 2'b00;
  reg  [        63:0] val                [           4];
  reg  [         7:0] inc                [ALL_COUNTERS];
  reg  [        17:0] ev_alarm = '0;
  reg  [         1:0] ev_tti_ecc = '0;

  // tandem connection side: configuration out, window, status and events in
  wire [         5:0] cfg_tcm_tx_mode;
  wire [        11:0] cfg_tcm_rx_mode;
  wire [        11:0] cfg_tcm_dm_mode;
  wire [         5:0] cfg_tcm_ais_en;
  wire [         5:0] cfg_tcm_bdi_en;
  wire [         5:0] cfg_tcm_tim_act;
  wire                cfg_sm_tim_act;
  wire                cfg_pm_tim_act;
  wire [        15:0] cfg_tim_mode;
  wire                dm_start;
  wire [         2:0] dm_level;
  wire                win_wr;
  wire                win_rd;
  wire                win_validate;
  wire                win_invalidate;
  wire [         1:0] win_table;
  wire [         2:0] win_layer;
  wire [         5:0] win_byte;
  wire [         7:0] win_wdata;
  reg                 win_done = 1'b0;
  reg  [         7:0] win_rdata = '0;
  reg                 win_rvalid = 1'b0;
  reg                 win_runcorr = 1'b0;
  // TCM_STATUSk fields as the register shows them, TIM apart because it comes from the tables
  reg  [        11:0] tcm_st             [      LEVELS];
  reg  [        15:0] dm_result          [      LEVELS];
  reg  [         7:0] tti_tim = '0;
  reg  [         6:0] tti_tx_valid = '0;
  reg  [         7:0] tti_exp_valid = '0;
  reg  [         7:0] tti_rx_valid = '0;
  reg  [         5:0] ev_dm_done = '0;
  reg  [         5:0] ev_dm_failed = '0;
  wire [         5:0] st_tcm_field       [          12];
  wire [        95:0] dm_result_flat;
  wire [        23:0] tcm_bip_flat;
  wire [        23:0] tcm_bei_flat;

  // alarm event k also drives the counter of the same event
  wire [         7:0] inc_eff            [ALL_COUNTERS];
  genvar gi;
  generate
    for (gi = 0; gi < ALL_COUNTERS; gi++) begin : g_inc
      assign inc_eff[gi] = inc[gi] | ((gi == 16 && ev_alarm[0]) || (gi == 17 && ev_alarm[1]) ||
                                      (gi == 15 && ev_alarm[2]) || (gi == 13 && ev_alarm[3]) ||
                                      (gi == 14 && ev_alarm[4]) || (gi == 7 && ev_alarm[5]) ||
                                      (gi == 8 && ev_alarm[6]) || (gi == 9 && ev_alarm[7]) ||
                                      (gi == 10 && ev_alarm[8]) || (gi == 12 && ev_alarm[9]) ||
                                      (gi == 18 && ev_alarm[10]) || (gi == 19 && ev_alarm[11]) ||
                                      (gi == 20 && ev_alarm[12]) || (gi == 21 && ev_alarm[13]) ||
                                      (gi == 22 && ev_alarm[14]) || (gi == 23 && ev_alarm[15]) ||
                                      (gi == 24 && ev_alarm[16]) || (gi == 25 && ev_alarm[17]) ||
                                      (gi == TCM_FIRST + 12 && ev_tti_ecc[0]) ||
                                      (gi == TCM_FIRST + 13 && ev_tti_ecc[1]));
    end
  endgenerate

  generate
    for (gi = 0; gi < LEVELS; gi++) begin : g_tcm
      for (genvar f = 0; f < 12; f++) begin : g_field
        assign st_tcm_field[f][gi] = tcm_st[gi][f];
      end
      assign dm_result_flat[16*gi+:16] = dm_result[gi];
      assign tcm_bip_flat[4*gi+:4] = inc_eff[TCM_FIRST+2*gi][3:0];
      assign tcm_bei_flat[4*gi+:4] = inc_eff[TCM_FIRST+2*gi+1][3:0];
    end
  endgenerate

  wire [99:0] prbs_flat;
  generate
    for (gi = 0; gi < PRBS_LANES; gi++) begin : g_prbs
      assign prbs_flat[5*gi+:5] = inc_eff[COUNTERS+gi][4:0];
    end
  endgenerate

  // key-exchange channel: a stand-in for kd_kex in pclk and for the overhead stages in clk
  localparam [11:0] R_KEX = 12'h400;
  localparam [31:0] CMD_KEY_CHAN = 32'h800;
  localparam [31:0] GCC_FLAGS = 32'h7E7E_7E7E;
  wire                kex_reg_req;
  wire                kex_reg_write;
  wire [         7:0] kex_reg_addr;
  wire [        31:0] kex_reg_wdata;
  wire [         3:0] kex_reg_strb;
  logic [       31:0] kex_reg_rdata;
  logic               kex_reg_err;
  wire                kex_key_ld_tx;
  wire                kex_key_ld_rx;
  wire [       255:0] kex_key_ld_key;
  wire [        63:0] kex_key_ld_seq;
  reg                 kex_key_ld_refuse = 1'b0;
  wire                kex_zeroize;
  wire                kex_snap;
  wire                kex_snap_clear;
  wire [         4:0] kex_inj;
  reg                 kex_irq = 1'b0;
  reg                 kex_tx_en = 1'b0;
  reg                 kex_rx_en = 1'b0;
  reg  [        31:0] kex_line_tx_word = '0;
  reg                 kex_line_tx_valid = 1'b0;
  wire                kex_line_tx_take;
  wire                kex_line_ready;
  wire                kex_line_tx_underrun;
  wire                kex_line_rx_valid;
  wire [        31:0] kex_line_rx_word;
  wire                kex_line_rx_gap;
  wire                gcc_tx_en;
  wire [        31:0] gcc_tx_word;
  wire                gcc_tx_avail;
  reg                 gcc_tx_pop = 1'b0;
  wire                gcc_rx_en;
  reg                 gcc_rx_valid = 1'b0;
  reg  [        31:0] gcc_rx_word = '0;
  reg                 gcc_rx_gap = 1'b0;

  kd_mgt dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pclk               (pclk),
      .presetn            (presetn),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .cfg_secure         (cfg_secure),
      .cfg_ais_on_fail    (cfg_ais_on_fail),
      .cfg_fec_corr_en    (cfg_fec_corr_en),
      .cfg_prbs_gen_en    (cfg_prbs_gen_en),
      .cfg_prbs_chk_en    (cfg_prbs_chk_en),
      .cfg_lpbk_ne        (cfg_lpbk_ne),
      .cfg_lpbk_fe        (cfg_lpbk_fe),
      .cfg_tx_slot        (cfg_tx_slot),
      .cfg_tx_aid         (cfg_tx_aid),
      .cfg_rx_aid         (cfg_rx_aid),
      .cfg_lof_set        (cfg_lof_set),
      .cfg_lof_clr        (cfg_lof_clr),
      .cfg_lom_set        (cfg_lom_set),
      .cfg_lom_clr        (cfg_lom_clr),
      .cfg_mismatch_limit (cfg_mismatch_limit),
      .cfg_tcm_tx_mode    (cfg_tcm_tx_mode),
      .cfg_tcm_rx_mode    (cfg_tcm_rx_mode),
      .cfg_tcm_dm_mode    (cfg_tcm_dm_mode),
      .cfg_tcm_ais_en     (cfg_tcm_ais_en),
      .cfg_tcm_bdi_en     (cfg_tcm_bdi_en),
      .cfg_tcm_tim_act    (cfg_tcm_tim_act),
      .cfg_sm_tim_act     (cfg_sm_tim_act),
      .cfg_pm_tim_act     (cfg_pm_tim_act),
      .cfg_tim_mode       (cfg_tim_mode),
      .dp_hold            (dp_hold),
      .key_ld_tx          (key_ld_tx),
      .key_ld_rx          (key_ld_rx),
      .key_ld_slot        (key_ld_slot),
      .key_ld_key         (key_ld_key),
      .key_ld_ctr         (key_ld_ctr),
      .zeroize            (zeroize),
      .inj_sm_bip         (inj[0]),
      .inj_fec_sym        (inj[1]),
      .inj_tag            (inj[2]),
      .inj_lrx_ecc_single (inj[3]),
      .inj_lrx_ecc_double (inj[4]),
      .inj_fdec_ecc_single(inj[5]),
      .inj_fdec_ecc_double(inj[6]),
      .inj_stx_ecc_single (inj[7]),
      .inj_stx_ecc_double (inj[8]),
      .inj_srx_ecc_single (inj[9]),
      .inj_srx_ecc_double (inj[10]),
      .inj_tti_ecc_single (inj[11]),
      .inj_tti_ecc_double (inj[12]),
      .inj_tcm_bip        (inj[18:13]),
      .dm_start           (dm_start),
      .dm_level           (dm_level),
      .win_wr             (win_wr),
      .win_rd             (win_rd),
      .win_validate       (win_validate),
      .win_invalidate     (win_invalidate),
      .win_table          (win_table),
      .win_layer          (win_layer),
      .win_byte           (win_byte),
      .win_wdata          (win_wdata),
      .win_done           (win_done),
      .win_rdata          (win_rdata),
      .win_rvalid         (win_rvalid),
      .win_runcorr        (win_runcorr),
      .st_lane_lock       (st_lane_lock),
      .st_lane_align      (st_bits[0]),
      .st_oof             (st_bits[1]),
      .st_lof             (st_bits[2]),
      .st_oom             (st_bits[3]),
      .st_lom             (st_bits[4]),
      .st_ais             (st_bits[5]),
      .st_lck             (st_bits[6]),
      .st_oci             (st_bits[7]),
      .st_sm_bdi          (st_bits[8]),
      .st_pm_bdi          (st_bits[9]),
      .st_tx_slot_active  (st_bits[10]),
      .st_rx_slot_active  (st_bits[11]),
      .st_tx_slot_ready   (st_bits[13:12]),
      .st_rx_slot_ready   (st_bits[15:14]),
      .st_rx_state        (st_bits[17:16]),
      .st_tx_key_busy     (st_bits[18]),
      .st_rx_key_busy     (st_bits[19]),
      .st_tx_slot_in_use  (st_in_use),
      .val_tx_ctr0        (val[0]),
      .val_tx_ctr1        (val[1]),
      .val_rx_floor0      (val[2]),
      .val_rx_floor1      (val[3]),
      .st_tcm_ltc         (st_tcm_field[0]),
      .st_tcm_ais         (st_tcm_field[1]),
      .st_tcm_lck         (st_tcm_field[2]),
      .st_tcm_oci         (st_tcm_field[3]),
      .st_tcm_iae         (st_tcm_field[4]),
      .st_tcm_biae        (st_tcm_field[5]),
      .st_tcm_bdi         (st_tcm_field[6]),
      .st_tcm_tsf         (st_tcm_field[8]),
      .st_dm_running      (st_tcm_field[9]),
      .st_dm_done         (st_tcm_field[10]),
      .st_dm_failed       (st_tcm_field[11]),
      .val_dm_result      (dm_result_flat),
      .st_tti_tim         (tti_tim),
      .st_tti_tx_valid    (tti_tx_valid),
      .st_tti_exp_valid   (tti_exp_valid),
      .st_tti_rx_valid    (tti_rx_valid),
      .ev_fec_corr        (inc_eff[0]),
      .ev_fec_uncorr      (inc_eff[1][3:0]),
      .ev_sm_bip          (inc_eff[2][3:0]),
      .ev_sm_bei          (inc_eff[3][3:0]),
      .ev_pm_bip          (inc_eff[4][3:0]),
      .ev_pm_bei          (inc_eff[5][3:0]),
      .ev_verd_pass       (inc_eff[6][0]),
      .ev_verd_mismatch   (inc_eff[7][0]),
      .ev_verd_replay     (inc_eff[8][0]),
      .ev_verd_nokey      (inc_eff[9][0]),
      .ev_verd_lost       (inc_eff[10][0]),
      .ev_tx_smf          (inc_eff[11][0]),
      .ev_tx_break        (inc_eff[12][0]),
      .ev_sof_err         (inc_eff[13][0]),
      .ev_mfas_err        (inc_eff[14][0]),
      .ev_fas_err         (inc_eff[15][0]),
      .ev_skew_err        (inc_eff[16][0]),
      .ev_lane_slip       (inc_eff[17][0]),
      .ev_lrx_ecc_corr    (inc_eff[18][0]),
      .ev_lrx_ecc_uncorr  (inc_eff[19][0]),
      .ev_fdec_ecc_corr   (inc_eff[20][0]),
      .ev_fdec_ecc_uncorr (inc_eff[21][0]),
      .ev_stx_ecc_corr    (inc_eff[22][0]),
      .ev_stx_ecc_uncorr  (inc_eff[23][0]),
      .ev_srx_ecc_corr    (inc_eff[24][0]),
      .ev_srx_ecc_uncorr  (inc_eff[25][0]),
      .ev_prbs_err        (prbs_flat),
      .ev_tcm_bip         (tcm_bip_flat),
      .ev_tcm_bei         (tcm_bei_flat),
      .ev_dm_done         (ev_dm_done),
      .ev_dm_failed       (ev_dm_failed),
      .ev_tti_ecc_corr    (inc_eff[TCM_FIRST+12][0]),
      .ev_tti_ecc_uncorr  (inc_eff[TCM_FIRST+13][0]),
      .kex_reg_req         (kex_reg_req),
      .kex_reg_write       (kex_reg_write),
      .kex_reg_addr        (kex_reg_addr),
      .kex_reg_wdata       (kex_reg_wdata),
      .kex_reg_strb        (kex_reg_strb),
      .kex_reg_rdata       (kex_reg_rdata),
      .kex_reg_err         (kex_reg_err),
      .kex_key_ld_tx       (kex_key_ld_tx),
      .kex_key_ld_rx       (kex_key_ld_rx),
      .kex_key_ld_key      (kex_key_ld_key),
      .kex_key_ld_seq      (kex_key_ld_seq),
      .kex_key_ld_refuse   (kex_key_ld_refuse),
      .kex_zeroize         (kex_zeroize),
      .kex_snap            (kex_snap),
      .kex_snap_clear      (kex_snap_clear),
      .kex_inj_tag         (kex_inj[0]),
      .kex_inj_tx_single   (kex_inj[1]),
      .kex_inj_tx_double   (kex_inj[2]),
      .kex_inj_rx_single   (kex_inj[3]),
      .kex_inj_rx_double   (kex_inj[4]),
      .kex_irq             (kex_irq),
      .kex_tx_en           (kex_tx_en),
      .kex_rx_en           (kex_rx_en),
      .kex_line_tx_word    (kex_line_tx_word),
      .kex_line_tx_valid   (kex_line_tx_valid),
      .kex_line_tx_take    (kex_line_tx_take),
      .kex_line_ready      (kex_line_ready),
      .kex_line_tx_underrun(kex_line_tx_underrun),
      .kex_line_rx_valid   (kex_line_rx_valid),
      .kex_line_rx_word    (kex_line_rx_word),
      .kex_line_rx_gap     (kex_line_rx_gap),
      .gcc_tx_en           (gcc_tx_en),
      .gcc_tx_word         (gcc_tx_word),
      .gcc_tx_avail        (gcc_tx_avail),
      .gcc_tx_pop          (gcc_tx_pop),
      .gcc_rx_en           (gcc_rx_en),
      .gcc_rx_valid        (gcc_rx_valid),
      .gcc_rx_word         (gcc_rx_word),
      .gcc_rx_gap          (gcc_rx_gap)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $error("%s", what);
    end
  endfunction

  // the datapath is held through every datapath reset
  always @(negedge clk) if (!rst_n) check(dp_hold === 1'b1, "datapath not held in its reset");

  // register model
  logic [31:0] m_ctrl, m_lof, m_lom, m_mismatch, m_tx_aid, m_rx_aid, m_irq_en, m_alarm;
  logic [ 63:0] m_load_ctr;
  logic [255:0] m_key;
  logic [  7:0] m_key_staged;

  // datapath copy of the configuration, as the last completed handoff left it
  logic [31:0] d_ctrl, d_lof, d_lom, d_mismatch, d_tx_aid, d_rx_aid;

  // tandem connection registers, and the datapath copy of the ones in the configuration set
  logic [31:0] m_tcm_ctrl[LEVELS], d_tcm_ctrl[LEVELS];
  logic [31:0] m_sm_tti, m_pm_tti, d_sm_tti, d_pm_tti;
  logic [31:0] m_tti_addr, m_tti_wdata, m_tti_rdata, m_tcm_irq_en, m_tti_alarm, m_tti_irq_en;
  logic [31:0] m_tcm_alarm[LEVELS];

  task automatic model_mg_reset();
    m_ctrl = 32'h4;
    m_lof = 32'h0A080A08;
    m_lom = 32'h0A080A08;
    m_mismatch = 32'h3;
    m_tx_aid = 0;
    m_rx_aid = 0;
    m_irq_en = 0;
    m_alarm = 0;
    m_load_ctr = 0;
    m_key = 0;
    m_key_staged = 0;
    foreach (m_tcm_ctrl[k]) m_tcm_ctrl[k] = 0;
    m_sm_tti = 0;
    m_pm_tti = 0;
    m_tti_addr = 0;
    m_tti_wdata = 0;
    m_tti_rdata = 0;
    foreach (m_tcm_alarm[k]) m_tcm_alarm[k] = 0;
    m_tcm_irq_en = 0;
    m_tti_alarm  = 0;
    m_tti_irq_en = 0;
  endtask

  task automatic model_dp_reset();
    d_ctrl = 32'h4;
    d_lof = 32'h0A080A08;
    d_lom = 32'h0A080A08;
    d_mismatch = 32'h3;
    d_tx_aid = 0;
    d_rx_aid = 0;
    foreach (d_tcm_ctrl[k]) d_tcm_ctrl[k] = 0;
    d_sm_tti = 0;
    d_pm_tti = 0;
  endtask

  task automatic model_handoff();
    d_ctrl = m_ctrl;
    d_lof = m_lof;
    d_lom = m_lom;
    d_mismatch = m_mismatch;
    d_tx_aid = m_tx_aid;
    d_rx_aid = m_rx_aid;
    d_tcm_ctrl = m_tcm_ctrl;
    d_sm_tti = m_sm_tti;
    d_pm_tti = m_pm_tti;
  endtask

  task automatic check_cfg(input string when);
    check(
        {cfg_tx_slot, 1'b0, cfg_lpbk_fe, cfg_lpbk_ne, cfg_prbs_chk_en, cfg_prbs_gen_en,
           cfg_fec_corr_en, cfg_ais_on_fail, cfg_secure} == d_ctrl[8:0],
        $sformatf(
        "%s: datapath CTRL fields %b, expected %b",
        when,
        {
          cfg_tx_slot,
          1'b0,
          cfg_lpbk_fe,
          cfg_lpbk_ne,
          cfg_prbs_chk_en,
          cfg_prbs_gen_en,
          cfg_fec_corr_en,
          cfg_ais_on_fail,
          cfg_secure
        },
        d_ctrl[8:0]
        ));
    check({cfg_lof_clr, cfg_lof_set} == d_lof && {cfg_lom_clr, cfg_lom_set} == d_lom, $sformatf(
          "%s: datapath LOF/LOM thresholds", when));
    check(cfg_mismatch_limit == d_mismatch[3:0], $sformatf("%s: datapath mismatch limit", when));
    check(cfg_tx_aid == d_tx_aid && cfg_rx_aid == d_rx_aid, $sformatf("%s: datapath AIDs", when));
    for (int k = 0; k < LEVELS; k++) begin
      logic [31:0] seen;
      seen = {
        18'd0,
        cfg_tim_mode[2*k+4+:2],
        1'b0,
        cfg_tcm_tim_act[k],
        cfg_tcm_bdi_en[k],
        cfg_tcm_ais_en[k],
        2'd0,
        cfg_tcm_dm_mode[2*k+:2],
        1'b0,
        cfg_tcm_rx_mode[2*k+:2],
        cfg_tcm_tx_mode[k]
      };
      check(seen == d_tcm_ctrl[k], $sformatf(
            "%s: datapath TCM%0d fields %04x, expected %04x", when, k + 1, seen, d_tcm_ctrl[k]));
    end
    check(
        {cfg_tim_mode[1:0], 1'b0, cfg_sm_tim_act} == d_sm_tti[13:10] &&
              {cfg_tim_mode[3:2], 1'b0, cfg_pm_tim_act} == d_pm_tti[13:10],
        $sformatf("%s: datapath SM and PM trail trace fields", when));
  endtask

  function automatic logic [9:0] defects_of(input logic [19:0] st);
    return {st[9:1], !st[0]};
  endfunction

  function automatic logic [31:0] status_expected(input bit cmd_busy, input bit cfg_busy,
                                                  input bit dp_ready);
    return {
      m_key_staged,
      dp_ready && st_in_use[!st_bits[10]],
      dp_ready,
      cfg_busy,
      cmd_busy,
      dp_ready ? st_bits : 20'h0
    };
  endfunction

  // ALARM with its bit 28, the summary of the tandem connection and trail trace alarms
  function automatic logic [31:0] alarm_expected();
    bit any = m_tti_alarm != 0;
    foreach (m_tcm_alarm[k]) any |= m_tcm_alarm[k] != 0;
    return m_alarm | (32'(any) << 28);
  endfunction

  // datapath traffic and its record
  bit traffic = 0;
  longint unsigned cum[ALL_COUNTERS];
  bit recording = 0;
  longint unsigned rec[$][ALL_COUNTERS];
  logic [63:0] rec_val[$][4];

  bit alarm_quiet = 0;

  // counters whose events also set alarms
  function automatic bit sets_alarm(input int k);
    return (k >= 7 && k <= 10) || (k >= 12 && k <= 25) || k >= TCM_FIRST + 12;
  endfunction

  // the table error events set TCM_ALARM bits, so they run only where a test expects them
  bit tti_ecc_traffic = 0;

  function automatic logic [7:0] inc_max(input int k);
    if (alarm_quiet && sets_alarm(k)) return 8'd0;
    if (k == 0) return 8'hFF;
    if (k < 6) return 8'd15;
    if (k < COUNTERS) return 8'd1;
    if (k < TCM_FIRST) return 8'd31;
    if (k < TCM_FIRST + 12) return 8'd8;
    return tti_ecc_traffic ? 8'd1 : 8'd0;
  endfunction

  initial begin
    for (int k = 0; k < LEVELS; k++) begin
      tcm_st[k] = 0;
      dm_result[k] = 0;
    end
    for (int k = 0; k < ALL_COUNTERS; k++) begin
      inc[k] = 0;
      cum[k] = 0;
    end
    for (int v = 0; v < 4; v++) val[v] = 0;
  end

  always @(negedge clk) begin
    for (int k = 0; k < ALL_COUNTERS; k++)
    inc[k] <= (traffic && $urandom_range(3) != 0) ? $urandom_range(inc_max(k)) : 8'd0;
    for (int v = 0; v < 4; v++) val[v] <= {$urandom(), $urandom()};
  end

  // cumulative counts as the counters see them, cleared by a datapath reset
  always @(posedge clk) begin
    longint unsigned row[ALL_COUNTERS];
    logic [63:0] vrow[4];
    if (!rst_n) begin
      for (int k = 0; k < ALL_COUNTERS; k++) cum[k] = 0;
    end else begin
      for (int k = 0; k < ALL_COUNTERS; k++) cum[k] += inc_eff[k];
    end
    if (recording) begin
      for (int k = 0; k < ALL_COUNTERS; k++) row[k] = cum[k];
      for (int v = 0; v < 4; v++) vrow[v] = val[v];
      rec.push_back(row);
      rec_val.push_back(vrow);
    end
  end

  // datapath monitors: key loads, zeroize, injection
  typedef struct {
    bit rx;
    bit slot;
    logic [255:0] key;
    logic [63:0] ctr;
  } load_t;
  load_t loads[$];
  int zeroizes = 0;
  int inj_pulses[INJ_BITS];
  logic [INJ_BITS-1:0] inj_last = 0;
  logic prev_tx = 0, prev_rx = 0;
  logic [255:0] prev_key;
  logic [63:0] prev_ctr;
  logic prev_slot;
  bit check_after = 0;
  logic [255:0] pulse_key;
  logic [63:0] pulse_ctr;

  // a reset may clear the key right after its pulse
  always @(posedge clk)
    if (!rst_n) begin
      check_after = 0;
    end else begin
      if (key_ld_tx || key_ld_rx) begin
        load_t l;
        check(!(key_ld_tx && key_ld_rx), "both key load pulses at once");
        check(!(prev_tx || prev_rx), "key load pulse longer than one cycle");
        check(prev_key == key_ld_key && prev_ctr == key_ld_ctr && prev_slot == key_ld_slot,
              "key load fields changed in the cycle before the pulse");
        l.rx   = key_ld_rx;
        l.slot = key_ld_slot;
        l.key  = key_ld_key;
        l.ctr  = key_ld_ctr;
        loads.push_back(l);
        check_after = 1;
        pulse_key   = key_ld_key;
        pulse_ctr   = key_ld_ctr;
      end else if (check_after) begin
        check(key_ld_key == pulse_key && key_ld_ctr == pulse_ctr,
              "key load fields changed in the cycle after the pulse");
        check_after = 0;
      end
      prev_tx   = key_ld_tx;
      prev_rx   = key_ld_rx;
      prev_key  = key_ld_key;
      prev_ctr  = key_ld_ctr;
      prev_slot = key_ld_slot;
      if (zeroize) zeroizes++;
      for (int b = 0; b < INJ_BITS; b++) inj_pulses[b] += inj[b];
      if (inj != 0) inj_last = inj;
    end

  // Key-exchange channel stand-in. The window answers from one register at offset 0 and refuses
  // offset 0xF0. Every access, key load and pulse is logged for the tests to read.
  typedef struct {
    bit write;
    logic [7:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } kex_access_t;
  kex_access_t kex_accesses[$];
  logic [31:0] kex_scratch = '0;
  int kex_loads_tx = 0, kex_loads_rx = 0, kex_zeroizes = 0, kex_snaps = 0, kex_snap_clears = 0;
  int kex_inj_pulses[5];
  logic [255:0] kex_last_key;
  logic [63:0] kex_last_seq;
  bit kex_key_seen_idle = 0;

  always @* begin
    kex_reg_err   = kex_reg_req && (kex_reg_addr == 8'hF0);
    kex_reg_rdata = (kex_reg_req && !kex_reg_write) ? kex_scratch ^ {24'hC0FFEE, kex_reg_addr} :
        32'h0;
  end

  always @(posedge pclk)
    if (presetn) begin
      if (kex_reg_req) begin
        kex_accesses.push_back('{kex_reg_write, kex_reg_addr, kex_reg_wdata, kex_reg_strb});
        if (kex_reg_write && kex_reg_addr == 8'h00 && !kex_reg_err) kex_scratch <= kex_reg_wdata;
      end
      check(!(kex_key_ld_tx && kex_key_ld_rx), "both channel key loads at once");
      if (kex_key_ld_tx || kex_key_ld_rx) begin
        kex_loads_tx += kex_key_ld_tx;
        kex_loads_rx += kex_key_ld_rx;
        kex_last_key = kex_key_ld_key;
        kex_last_seq = kex_key_ld_seq;
      end else if (kex_key_ld_key != 0 || kex_key_ld_seq != 0) begin
        kex_key_seen_idle = 1;
      end
      kex_zeroizes += kex_zeroize;
      kex_snaps += kex_snap;
      kex_snap_clears += kex_snap_clear;
      for (int b = 0; b < 5; b++) kex_inj_pulses[b] += kex_inj[b];
    end

  // Transmit source: words A5nn_nnnn in order, offered whenever the channel sends. The offered word
  // changes at the falling edge, so the crossing takes it at the rising edge without a race.
  typedef struct {
    logic [31:0] word;
    int epoch;
    realtime at;
  } kex_word_t;
  kex_word_t kex_taken[$];
  int unsigned kex_next_seq = 1;
  bit kex_source_on = 0;
  int kex_epoch = 0;
  realtime kex_take_prev = 0;
  real kex_take_gap_min = 1e9;
  real kex_tx_lat_min = 1e9, kex_tx_lat_max = 0;
  real kex_rx_lat_min = 1e9, kex_rx_lat_max = 0;
  realtime kex_push_from[$];

  // each reset may lose the words in flight, never more, and tx_en low drops the transmit ones
  int kex_tx_epoch = 0;
  always @(negedge rst_n_ext or negedge presetn_ext) kex_epoch++;
  always @(negedge rst_n_ext or negedge presetn_ext or negedge kex_tx_en) kex_tx_epoch++;

  always @(posedge pclk)
    if (presetn && kex_line_tx_take) begin
      check(kex_line_tx_valid && kex_line_ready, "word taken with none offered or the line down");
      kex_taken.push_back('{kex_line_tx_word, kex_tx_epoch, $realtime});
      kex_push_from.push_back($realtime);
      if (kex_take_prev != 0 && $realtime - kex_take_prev < kex_take_gap_min)
        kex_take_gap_min = $realtime - kex_take_prev;
      kex_take_prev = $realtime;
      kex_next_seq++;
    end

  always @(negedge pclk) begin
    kex_line_tx_word  = 32'hA500_0000 | kex_next_seq;
    kex_line_tx_valid = kex_source_on && kex_tx_en;
  end

  // the word enters the clk-side buffer
  always @(posedge clk)
    if (rst_n && dut.u_kex.tx_push && kex_push_from.size() != 0) begin
      automatic real lat = $realtime - kex_push_from.pop_front();
      if (lat < kex_tx_lat_min) kex_tx_lat_min = lat;
      if (lat > kex_tx_lat_max) kex_tx_lat_max = lat;
    end

  // Frames at the clk side: word 306 every gcc_period cycles takes a word or sends flags, and the
  // receive stage hands over one item. The underrun model follows the rule of the buffer.
  int gcc_period = 60;
  int gcc_count = 0;
  bit gcc_frames_on = 0;
  bit gcc_rx_check = 1;
  int gcc_words = 0, gcc_flags = 0, gcc_lost = 0, gcc_underruns_expected = 0, kex_underruns = 0;
  bit gcc_delivered = 0;
  typedef struct {
    logic [32:0] word;
    int epoch;
    realtime at;
  } kex_item_t;
  kex_item_t gcc_rx_sent[$];
  logic [31:0] gcc_burst[$];
  int kex_rx_items = 0, kex_rx_gaps = 0, kex_rx_lost = 0;

  always @(negedge clk) begin
    gcc_tx_pop   = 1'b0;
    gcc_rx_valid = 1'b0;
    if (gcc_frames_on && rst_n) begin
      gcc_count++;
      if (gcc_count >= gcc_period) begin
        gcc_count    = 0;
        gcc_tx_pop   = gcc_tx_en;
        gcc_rx_valid = gcc_rx_en;
        gcc_rx_word  = $urandom;
        gcc_rx_gap   = ($urandom_range(3) == 0);
      end
    end
    if (gcc_burst.size() != 0) begin
      gcc_rx_valid = 1'b1;
      gcc_rx_word  = gcc_burst.pop_front();
      gcc_rx_gap   = 1'b0;
    end
  end

  always @(posedge clk)
    if (rst_n) begin
      if (!gcc_tx_en || !dut.mgt_mg_up) gcc_delivered = 0;
      if (gcc_tx_pop && gcc_tx_avail) begin
        automatic bit found = 0;
        gcc_words++;
        gcc_delivered = 1;
        check(gcc_tx_word != GCC_FLAGS, "flags taken from the buffer");
        while (kex_taken.size() != 0 && !found) begin
          automatic kex_word_t e = kex_taken.pop_front();
          if (e.word == gcc_tx_word) found = 1;
          else begin
            gcc_lost++;
            check(e.epoch != kex_tx_epoch, $sformatf(
                  "channel word %h lost with no reset, %h came instead", e.word, gcc_tx_word));
          end
        end
        check(found, $sformatf("channel word %h on the line was never taken, or came twice",
                               gcc_tx_word));
      end else if (gcc_tx_pop) begin
        gcc_flags++;
        if (gcc_delivered && dut.mgt_mg_up) gcc_underruns_expected++;
      end
      // an item made while the management side is in reset is dropped there
      if (gcc_rx_valid)
        gcc_rx_sent.push_back('{{gcc_rx_gap, gcc_rx_word}, dut.mgt_mg_up ? kex_epoch : -1, $realtime});
    end else begin
      gcc_delivered = 0;
    end

  always @(posedge pclk)
    if (presetn) begin
      kex_underruns += kex_line_tx_underrun;
      if (kex_line_rx_valid) begin
        check(kex_line_ready, "receive item delivered with the line down");
        kex_rx_items++;
        kex_rx_gaps += kex_line_rx_gap;
        if (gcc_rx_check) begin
          automatic bit found = 0;
          automatic bit exact = 0;
          // An item left over from before a reset may carry a gap too, so an exact match anywhere
          // in the list goes ahead of the first gap.
          foreach (gcc_rx_sent[i]) exact |= gcc_rx_sent[i].word == {kex_line_rx_gap, kex_line_rx_word};
          while (gcc_rx_sent.size() != 0 && !found) begin
            automatic kex_item_t e = gcc_rx_sent.pop_front();
            if (e.word == {kex_line_rx_gap, kex_line_rx_word} ||
                (!exact && e.word[32] && kex_line_rx_gap)) begin
              automatic real lat = $realtime - e.at;
              found = 1;
              if (lat < kex_rx_lat_min) kex_rx_lat_min = lat;
              if (lat > kex_rx_lat_max) kex_rx_lat_max = lat;
            end else begin
              kex_rx_lost++;
              check(e.epoch != kex_epoch, $sformatf("receive item %h lost with no reset", e.word));
            end
          end
          check(found, $sformatf("receive item %h never sent, or delivered twice", {
                                 kex_line_rx_gap, kex_line_rx_word}));
        end
      end
    end

  // deliveries of each alarm event into pclk
  int deliveries[18];
  generate
    for (gi = 0; gi < 18; gi++) begin : g_deliv
      always @(posedge pclk) if (dut.g_event_sync[gi].u_sync.dst_event) deliveries[gi]++;
    end
  endgenerate

  // The handoff register may hold a key only while its command is outstanding, and after a
  // management reset for at most four more pclk edges, while the datapath may still take it.
  int mg_reset_edges = 5;
  always @(negedge presetn) mg_reset_edges = 0;
  always @(posedge pclk) begin
    if (!dut.u_regs.cmd_req && mg_reset_edges >= 5)
      check(dut.u_regs.cmd_key == 0,
            "key left in the handoff register with no command outstanding");
    if (mg_reset_edges < 5) mg_reset_edges++;
  end

  // snapshot checks against the record
  logic [31:0] bank[ALL_COUNTERS];
  logic [63:0] bank_val[4];

  // trail trace window: a responder in place of the tables, with its own answer time
  typedef struct {
    int op;
    logic [1:0] table_sel;
    logic [2:0] layer;
    logic [5:0] byte_sel;
    logic [7:0] wdata;
  } win_op_t;
  win_op_t win_ops[$];
  int win_delay_max = 4;
  int win_delay_min = 0;
  logic [9:0] win_answer;
  int dm_starts = 0;
  logic [2:0] dm_start_level;
  // the level sets DM_RUNNING in the cycle after it takes a start, as the TCM unit does
  bit dm_runs = 0;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && dm_start) begin
        dm_starts++;
        dm_start_level = dm_level;
        if (dm_runs && dm_level >= 1 && dm_level <= LEVELS) tcm_st[dm_level-1][9] <= 1'b1;
      end
      if (rst_n && (win_wr || win_rd || win_validate || win_invalidate)) begin
        win_op_t o;
        int delay;
        check($onehot({win_wr, win_rd, win_validate, win_invalidate}), "window pulses together");
        o.op = win_wr ? 0 : win_rd ? 1 : win_validate ? 2 : 3;
        o.table_sel = win_table;
        o.layer = win_layer;
        o.byte_sel = win_byte;
        o.wdata = win_wdata;
        win_ops.push_back(o);
        delay = $urandom_range(win_delay_min, win_delay_max);
        repeat (delay) @(posedge clk);
        #0.1;
        win_answer = $urandom();
        win_done = 1'b1;
        {win_runcorr, win_rvalid, win_rdata} = win_answer;
        @(posedge clk);
        #0.1;
        win_done = 1'b0;
        {win_runcorr, win_rvalid, win_rdata} = ~win_answer;
      end
    end
  end

  // bits 8:0 only for a level whose receive side monitors or sinks, in the datapath's mode
  function automatic logic [31:0] tcm_status_expected(input int k);
    logic [1:0] rx_mode = d_tcm_ctrl[k][2:1];
    logic [8:0] defects = {tcm_st[k][8], tti_tim[k+2], tcm_st[k][6:0]};
    if (rx_mode != 2'd1 && rx_mode != 2'd2) defects = 0;
    return {20'd0, tcm_st[k][11:9], defects};
  endfunction

  // the defects of the status set the alarm bits of the same positions
  task automatic model_tcm_defects();
    for (int k = 0; k < LEVELS; k++) m_tcm_alarm[k][8:0] |= tcm_status_expected(k);
    m_tti_alarm[7:0] |= tti_tim;
  endtask

  // scenarios
  longint unsigned zero_base[ALL_COUNTERS];
  longint unsigned base1[ALL_COUNTERS];

  // the bank as 32-bit words: the counters in row order, then the 64-bit values low word first
  localparam BANK_WORDS = ALL_COUNTERS + 8;

  function automatic logic [11:0] bank_addr(input int w);
    if (w < COUNTERS) return R_CNT0 + 12'(4 * w);
    if (w < TCM_FIRST) return R_PRBS0 + 12'(4 * (w - COUNTERS));
    if (w < ALL_COUNTERS) return R_TCM_CNT0 + 12'(4 * (w - TCM_FIRST));
    return R_VAL0 + 12'(4 * (w - ALL_COUNTERS));
  endfunction

  function automatic logic [31:0] bank_word(input int w);
    if (w < ALL_COUNTERS) return bank[w];
    return bank_val[(w-ALL_COUNTERS)/2][32*((w-ALL_COUNTERS)%2)+:32];
  endfunction

  // shortest and longest hold after rst_n alone
  int hold_min = 1000;
  int hold_max = 0;
  int hold_count = 0;

  // Everything that waits on a clock is a method of this class, because the coverage build
  // copies a module task into every call, and the tests make hundreds of them.
  class mgt_sequences;
    // APB master
    task apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
             input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      #0.1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = wdata;
      pstrb = strb;
      @(posedge pclk);
      #0.1;
      penable = 1'b1;
      @(posedge pclk);
      check(pready === 1'b1, "pready low");
      rdata = prdata;
      err   = pslverr;
      #0.1;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    endtask

    task wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 0);
      logic [31:0] rdata;
      bit err;
      apb(1'b1, addr, data, 4'hF, rdata, err);
      check(err == exp_err, $sformatf(
            "write %03x = %08x: pslverr %0d, expected %0d", addr, data, err, exp_err));
    endtask

    task rd(input logic [11:0] addr, output logic [31:0] data, output bit err);
      apb(1'b0, addr, 32'h0, 4'hF, data, err);
    endtask

    task rd_check(input logic [11:0] addr, input logic [31:0] exp, input bit exp_err = 0);
      logic [31:0] data;
      bit err;
      rd(addr, data, err);
      check(err == exp_err && data == (exp_err ? 32'h0 : exp), $sformatf(
            "read %03x = %08x err %0d, expected %08x err %0d", addr, data, err, exp, exp_err));
    endtask

    task wait_idle(input string what);
      logic [31:0] s;
      bit err;
      int n = 0;
      do begin
        rd(R_STATUS, s, err);
        n++;
      end while ((s[ST_CMD_BUSY] || s[ST_CFG_BUSY] || !s[ST_DP_READY]) && n < 200);
      check(n < 200, $sformatf("%s: block never idle", what));
    endtask

    // model-following writes of the RW registers
    task wr_cfg(input logic [11:0] addr, input logic [31:0] data);
      wr(addr, data);
      case (addr)
        R_CTRL: m_ctrl = data & 32'h17F;
        R_LOF_THR: m_lof = data;
        R_LOM_THR: m_lom = data;
        R_MISMATCH: m_mismatch = data & 32'hF;
        R_TX_AID: m_tx_aid = data;
        R_RX_AID: m_rx_aid = data;
        R_IRQ_EN: m_irq_en = data & 32'h1FFF_FFFF;
        R_SM_TTI_CTRL: m_sm_tti = data & 32'h3400;
        R_PM_TTI_CTRL: m_pm_tti = data & 32'h3400;
        R_TTI_ADDR: m_tti_addr = data & 32'h373F;
        R_TTI_WDATA: m_tti_wdata = data & 32'hFF;
        R_TCM_IRQ_EN: m_tcm_irq_en = data & 32'hDFF;
        R_TTI_IRQ_EN: m_tti_irq_en = data & 32'h3FF;
        R_LOAD_CTR_LO: m_load_ctr[31:0] = data;
        R_LOAD_CTR_HI: m_load_ctr[63:32] = data;
        default: ;
      endcase
      if (addr >= R_KEY0 && addr < R_KEY0 + 32) begin
        m_key[255-32*((addr-R_KEY0)/4)-:32] = data;
        m_key_staged[(addr-R_KEY0)/4] = 1'b1;
      end
      if (addr >= R_TCM_CTRL1 && addr < R_TCM_CTRL1 + 4 * LEVELS)
        m_tcm_ctrl[(addr-R_TCM_CTRL1)/4] = data & 32'h3737;
    endtask

    task check_all_regs(input string when);
      rd_check(R_ID, 32'h4B444F54);
      rd_check(R_VERSION, 32'h00010002);
      rd_check(R_CTRL, m_ctrl);
      rd_check(R_LOF_THR, m_lof);
      rd_check(R_LOM_THR, m_lom);
      rd_check(R_MISMATCH, m_mismatch);
      rd_check(R_TX_AID, m_tx_aid);
      rd_check(R_RX_AID, m_rx_aid);
      rd_check(R_LOAD_CTR_LO, m_load_ctr[31:0]);
      rd_check(R_LOAD_CTR_HI, m_load_ctr[63:32]);
      rd_check(R_IRQ_EN, m_irq_en);
      rd_check(R_ALARM, alarm_expected());
      for (int k = 0; k < LEVELS; k++) rd_check(R_TCM_CTRL1 + 4 * k, m_tcm_ctrl[k]);
      rd_check(R_SM_TTI_CTRL, m_sm_tti);
      rd_check(R_PM_TTI_CTRL, m_pm_tti);
      rd_check(R_TTI_ADDR, m_tti_addr);
      rd_check(R_TTI_WDATA, m_tti_wdata);
      rd_check(R_TTI_RDATA, m_tti_rdata);
      for (int k = 0; k < LEVELS; k++) rd_check(R_TCM_ALARM1 + 4 * k, m_tcm_alarm[k]);
      rd_check(R_TTI_ALARM, m_tti_alarm);
      rd_check(R_TCM_IRQ_EN, m_tcm_irq_en);
      rd_check(R_TTI_IRQ_EN, m_tti_irq_en);
    endtask

    task read_bank();
      logic [31:0] lo, hi;
      bit err;
      for (int k = 0; k < COUNTERS; k++) begin
        rd(R_CNT0 + 4 * k, bank[k], err);
        check(!err, "counter read refused");
      end
      for (int k = 0; k < PRBS_LANES; k++) begin
        rd(R_PRBS0 + 4 * k, bank[COUNTERS+k], err);
        check(!err, "PRBS counter read refused");
      end
      for (int k = 0; k < TCM_COUNTERS; k++) begin
        rd(R_TCM_CNT0 + 4 * k, bank[TCM_FIRST+k], err);
        check(!err, "tandem connection counter read refused");
      end
      for (int v = 0; v < 4; v++) begin
        rd(R_VAL0 + 8 * v, lo, err);
        rd(R_VAL0 + 8 * v + 4, hi, err);
        bank_val[v] = {hi, lo};
      end
    endtask

    // a snapshot, and the record row that every counter of the bank matches
    task snapshot(input logic [31:0] cmd, input longint unsigned base[ALL_COUNTERS], output int row,
                  input string what);
      rec.delete();
      rec_val.delete();
      recording = 1;
      wr(R_CMD, cmd);
      wait_idle(what);
      recording = 0;
      read_bank();
      row = -1;
      for (int t = 0; t < rec.size() && row < 0; t++) begin
        bit all = 1;
        for (int k = 0; k < ALL_COUNTERS; k++) all &= (bank[k] == 32'(rec[t][k] - base[k]));
        if (all) row = t;
      end
      check(row >= 0, $sformatf("%s: no single cycle matches every counter in the bank", what));
      if (row >= 0) begin
        int vrow = -1;
        for (int t = 0; t < rec_val.size(); t++) begin
          bit all = 1;
          for (int v = 0; v < 4; v++) all &= (bank_val[v] == rec_val[t][v]);
          if (all) vrow = t;
        end
        check(vrow >= 0 && vrow - row >= 0 && vrow - row <= 3, $sformatf(
              "%s: 64-bit values not from the snapshot cycle (%0d, %0d)", what, row, vrow));
      end
    endtask

    // a window command, with its expected acceptance, and the access it must give
    task window_cmd(input logic [31:0] cmd, input bit exp_err, input string what);
      int n = win_ops.size();
      int op = cmd[4] ? 0 : cmd[5] ? 1 : cmd[6] ? 2 : 3;
      wr(R_CMD, cmd, exp_err);
      wait_idle(what);
      if (exp_err) begin
        check(win_ops.size() == n, $sformatf("%s: refused command reached the window", what));
        return;
      end
      check(win_ops.size() == n + 1, $sformatf("%s: %0d window accesses", what, win_ops.size() - n
            ));
      if (win_ops.size() != n + 1) return;
      check(
          win_ops[n].op == op && win_ops[n].table_sel == m_tti_addr[13:12] &&
                win_ops[n].layer == m_tti_addr[10:8] && win_ops[n].byte_sel == m_tti_addr[5:0] &&
                win_ops[n].wdata == m_tti_wdata[7:0],
          $sformatf(
          "%s: window access %0d %0d/%0d/%0d %02x",
          what,
          win_ops[n].op,
          win_ops[n].table_sel,
          win_ops[n].layer,
          win_ops[n].byte_sel,
          win_ops[n].wdata
          ));
      if (op == 1) m_tti_rdata = win_answer;
      rd_check(R_TTI_RDATA, m_tti_rdata);
    endtask

    task test_window();
      logic [31:0] s;
      bit err;
      int polls;
      // every command on legal entries of each table, answered at once or late
      for (int pass = 0; pass < 24; pass++) begin
        logic [1:0] table_sel = pass % 3;
        logic [2:0] layer = $urandom();
        logic [5:0] byte_sel = $urandom();
        if (table_sel == 0 && layer == 1) layer = 2;
        if (table_sel == 1) byte_sel[5] = 1'b0;
        win_delay_max = (pass % 2) ? 60 : 3;
        wr_cfg(R_TTI_ADDR,
               {$urandom() & 32'hFFFF_C8C0} | {table_sel, 1'b0, layer, 2'b00, byte_sel});
        wr_cfg(R_TTI_WDATA, $urandom());
        window_cmd(CMD_TTI_READ, 0, "window read");
        if (table_sel != 2) begin
          window_cmd(CMD_TTI_WRITE, 0, "window write");
          window_cmd(CMD_TTI_VALIDATE, 0, "window validate");
          window_cmd(CMD_TTI_INVALIDATE, 0, "window invalidate");
        end
      end

      // a slow read keeps CMD_BUSY, refuses a second command and leaves TTI_RDATA alone until done
      win_delay_min = 120;
      win_delay_max = 150;
      wr_cfg(R_TTI_ADDR, 32'h0000_1705);
      wr(R_CMD, CMD_TTI_READ);
      // TTI_RDATA is read ahead of STATUS, so a busy STATUS proves that the data read was the old one
      polls = 0;
      do begin
        logic [31:0] data;
        rd(R_TTI_RDATA, data, err);
        rd(R_STATUS, s, err);
        if (s[ST_CMD_BUSY]) begin
          check(data == m_tti_rdata, $sformatf(
                "TTI_RDATA %03x changed while the read was busy", data));
          polls++;
        end
      end while (s[ST_CMD_BUSY] && polls < 100);
      check(polls > 3, $sformatf("slow window read busy for %0d polls only", polls));
      m_tti_rdata = win_answer;
      rd_check(R_TTI_RDATA, m_tti_rdata);
      wr(R_CMD, CMD_TTI_READ);
      wr(R_CMD, CMD_SNAPSHOT, 1);
      wr(R_INJECT, 32'h1, 1);
      wait_idle("read behind a slow read");
      m_tti_rdata = win_answer;
      rd_check(R_TTI_RDATA, m_tti_rdata);
      win_delay_min = 0;
      win_delay_max = 4;

      // entries that do not exist, tables that take no writes, and more than one command bit
      wr_cfg(R_TTI_ADDR, 32'h0000_3000);
      window_cmd(CMD_TTI_READ, 1, "table 3");
      wr_cfg(R_TTI_ADDR, 32'h0000_0100);
      window_cmd(CMD_TTI_READ, 1, "transmit PM layer");
      window_cmd(CMD_TTI_WRITE, 1, "transmit PM layer");
      wr_cfg(R_TTI_ADDR, 32'h0000_1020);
      window_cmd(CMD_TTI_READ, 1, "expected byte 32");
      wr_cfg(R_TTI_ADDR, 32'h0000_2100);
      window_cmd(CMD_TTI_WRITE, 1, "write of the accepted table");
      window_cmd(CMD_TTI_VALIDATE, 1, "validate of the accepted table");
      window_cmd(CMD_TTI_INVALIDATE, 1, "invalidate of the accepted table");
      window_cmd(CMD_TTI_READ, 0, "read of the accepted PM layer");
      wr_cfg(R_TTI_ADDR, 32'h0000_213F);
      window_cmd(CMD_TTI_READ, 0, "read of accepted byte 63");
      window_cmd(CMD_TTI_READ | CMD_TTI_WRITE, 1, "two window bits");
      window_cmd(CMD_TTI_READ | CMD_SNAPSHOT, 1, "window and snapshot bits");
      check_all_regs("after the window");

      // A management reset during a slow read drops its result and TTI_RDATA returns to zero. A read
      // written as soon as the block is idle again waits for the orphaned access and then runs.
      win_delay_min = 120;
      win_delay_max = 150;
      wr_cfg(R_TTI_ADDR, 32'h0000_0203);
      wr(R_CMD, CMD_TTI_READ);
      repeat (3) @(posedge pclk);
      #3.1;
      presetn_ext = 1'b0;
      repeat (4) @(posedge pclk);
      model_mg_reset();
      release_mg_reset();
      repeat (2) @(posedge pclk);
      rd_check(R_TTI_RDATA, 0);
      win_delay_min = 0;
      win_delay_max = 4;
      wait_idle("read across a management reset");
      rd_check(R_TTI_RDATA, 0);
      // the datapath keeps the configuration it had
      check_cfg("after a management reset during a read");
      check(win_done === 1'b0 && win_ops.size() > 0, "orphaned access already answered");
      wr_cfg(R_TTI_ADDR, 32'h0000_1004);
      window_cmd(CMD_TTI_READ, 0, "read behind an orphaned access");
      check_all_regs("after a management reset during a read");
    endtask

    // delay measurement start: only a level in originate mode that is not measuring
    task start_cmd(input int level, input bit exp_err, input string what);
      int n = dm_starts;
      wr(R_CMD, CMD_DM_START | (level << 12), exp_err);
      wait_idle(what);
      check(dm_starts == n + (exp_err ? 0 : 1), $sformatf(
            "%s: %0d start pulses", what, dm_starts - n));
      if (!exp_err && dm_starts == n + 1)
        check(dm_start_level == level, $sformatf("%s: start of level %0d", what, dm_start_level));
    endtask

    task test_dm_start();
      for (int k = 0; k < LEVELS; k++) wr_cfg(R_TCM_CTRL1 + 4 * k, 32'h0000_0010 * ((k + 1) % 2));
      wait_idle("loopback and pass modes");
      model_handoff();
      for (int level = 0; level < 8; level++) start_cmd(level, 1, "start outside originate mode");

      // levels 2, 4 and 6 originate
      for (int k = 1; k < LEVELS; k += 2) wr_cfg(R_TCM_CTRL1 + 4 * k, 32'h0000_0021);
      wait_idle("originate mode");
      model_handoff();
      check_cfg("originate mode");
      start_cmd(0, 1, "start of level 0");
      start_cmd(7, 1, "start of level 7");
      for (int level = 1; level <= LEVELS; level++)
        start_cmd(level, level % 2, $sformatf("start of level %0d", level));
      check(cfg_tcm_dm_mode == 12'b10_01_10_01_10_01, "datapath DM modes");

      // a running measurement refuses a start of its own level only
      tcm_st[3][9] = 1'b1;
      repeat (4) @(posedge pclk);
      start_cmd(4, 1, "start of a running level");
      start_cmd(2, 0, "start beside a running level");
      tcm_st[3][9] = 1'b0;
      repeat (4) @(posedge pclk);
      start_cmd(4, 0, "start after the measurement ended");

      // once CMD_BUSY has cleared, the level already shows the measurement it took
      dm_runs = 1;
      start_cmd(6, 0, "start of level 6");
      start_cmd(6, 1, "second start of level 6");
      dm_runs = 0;
      tcm_st[5][9] = 1'b0;
      repeat (4) @(posedge pclk);

      // a start behind a mode change waits until the change has reached the datapath
      wr_cfg(R_TCM_CTRL1, 32'h0000_0020);
      wr(R_CMD, CMD_DM_START | (1 << 12), 1);
      wait_idle("mode change");
      model_handoff();
      start_cmd(1, 0, "start after the mode change");
      wr_cfg(R_TCM_CTRL1, 32'h0000_0000);
      start_cmd(1, 1, "start while leaving originate mode");
      wait_idle("mode change");
      model_handoff();
      start_cmd(1, 1, "start after leaving originate mode");
      check_cfg("after the start tests");
    endtask

    task check_tcm_status(input string when);
      for (int k = 0; k < LEVELS; k++) begin
        rd_check(R_TCM_STATUS1 + 4 * k, tcm_status_expected(k));
        rd_check(R_DM_RESULT1 + 4 * k, tcm_st[k][10] ? {16'd0, dm_result[k]} : 32'd0);
      end
      rd_check(R_TTI_STATUS, {
               tti_tim, tti_rx_valid, tti_exp_valid, tti_tx_valid[6:1], 1'b0, tti_tx_valid[0]});
    endtask

    task clear_tcm_alarms();
      for (int k = 0; k < LEVELS; k++) begin
        wr(R_TCM_ALARM1 + 4 * k, 32'hFFFF_FFFF);
        m_tcm_alarm[k] = 0;
      end
      wr(R_TTI_ALARM, 32'hFFFF_FFFF);
      m_tti_alarm = 0;
    endtask

    task test_tcm_status();
      // each level in each receive mode in turn
      for (int pass = 0; pass < 8; pass++) begin
        for (int k = 0; k < LEVELS; k++) wr_cfg(R_TCM_CTRL1 + 4 * k, ((pass + k) % 4) << 1);
        wait_idle("receive modes");
        model_handoff();
        // the last status, seen in the new modes
        model_tcm_defects();
        for (int k = 0; k < LEVELS; k++) begin
          tcm_st[k] = $urandom();
          dm_result[k] = $urandom();
        end
        {tti_tim, tti_rx_valid, tti_exp_valid, tti_tx_valid} = {$urandom(), $urandom()};
        model_tcm_defects();
        repeat (5) @(posedge pclk);
        check_tcm_status("random status");
        for (int k = 0; k < LEVELS; k++) rd_check(R_TCM_ALARM1 + 4 * k, m_tcm_alarm[k]);
        rd_check(R_TTI_ALARM, m_tti_alarm);
        rd_check(R_ALARM, alarm_expected());
      end

      // a result that changes while DONE is set stays hidden until the synchronizer has settled
      for (int k = 0; k < LEVELS; k++) tcm_st[k] = 0;
      tti_tim = 0;
      {tti_rx_valid, tti_exp_valid, tti_tx_valid} = 0;
      repeat (5) @(posedge pclk);
      check_tcm_status("cleared status");
      @(negedge clk);
      tcm_st[2][10] = 1'b1;
      dm_result[2]  = 16'hBEEF;
      repeat (5) @(posedge pclk);
      rd_check(R_DM_RESULT1 + 8, 32'h0000_BEEF);
      rd_check(R_TCM_STATUS1 + 8, 32'h0000_0400);
      tcm_st[2][10] = 1'b0;
      repeat (5) @(posedge pclk);
      check_tcm_status("cleared status");
      clear_tcm_alarms();
      for (int k = 0; k < LEVELS; k++) wr_cfg(R_TCM_CTRL1 + 4 * k, 0);
      wait_idle("transparent levels");
      model_handoff();
      check_all_regs("after the status test");
    endtask

    task pulse_tcm_event(input int level, input int bit_index);
      @(negedge clk);
      if (level < 0) ev_tti_ecc[bit_index-8] = 1'b1;
      else if (bit_index == 10) ev_dm_done[level] = 1'b1;
      else ev_dm_failed[level] = 1'b1;
      @(negedge clk);
      ev_tti_ecc   = 0;
      ev_dm_done   = 0;
      ev_dm_failed = 0;
    endtask

    task test_tcm_alarms();
      wr(R_ALARM, 32'hFFF_FFFF);
      m_alarm = 0;
      clear_tcm_alarms();
      wr_cfg(R_IRQ_EN, 0);
      wr_cfg(R_TCM_IRQ_EN, 0);
      wr_cfg(R_TTI_IRQ_EN, 0);
      check_all_regs("before the tandem connection alarms");

      // each event sets its own bit, ALARM bit 28 shows it, and its own enable makes irq
      for (int k = -1; k < LEVELS; k++) begin
        for (int e = 0; e < 2; e++) begin
          int b = (k < 0 ? 8 : 10) + e;
          logic [11:0] reg_addr = k < 0 ? R_TTI_ALARM : R_TCM_ALARM1 + 4 * k;
          logic [11:0] en_addr = k < 0 ? R_TTI_IRQ_EN : R_TCM_IRQ_EN;
          pulse_tcm_event(k, b);
          repeat (12) @(posedge pclk);
          rd_check(reg_addr, 32'h1 << b);
          rd_check(R_ALARM, 32'h1000_0000);
          check(irq == 1'b0, "irq from a disabled tandem connection alarm");
          wr_cfg(en_addr, 32'h1 << b);
          repeat (2) @(posedge pclk);
          check(irq == 1'b1, $sformatf("irq low with alarm bit %0d of %03x enabled", b, reg_addr));
          wr(R_ALARM, 32'h1000_0000);
          rd_check(R_ALARM, 32'h1000_0000);
          wr(reg_addr, 32'h1 << b);
          rd_check(reg_addr, 0);
          rd_check(R_ALARM, 0);
          repeat (2) @(posedge pclk);
          check(irq == 1'b0, "irq high after the tandem connection clear");
          wr_cfg(en_addr, 0);
        end
      end

      // IRQ_EN bit 28 enables every one of them at once
      wr_cfg(R_IRQ_EN, 32'h1000_0000);
      rd_check(R_IRQ_EN, 32'h1000_0000);
      pulse_tcm_event(3, 11);
      repeat (12) @(posedge pclk);
      m_tcm_alarm[3][11] = 1'b1;
      check(irq == 1'b1, "irq low with IRQ_EN bit 28 and a TCM alarm");
      wr(R_TCM_ALARM1 + 12, 32'h800);
      m_tcm_alarm[3] = 0;
      repeat (2) @(posedge pclk);
      check(irq == 1'b0, "irq high after the last TCM alarm was cleared");
      wr_cfg(R_IRQ_EN, 0);

      // a level's defect holds its bit for as long as it lasts, and TCM_IRQ_EN covers every level
      wr_cfg(R_TCM_CTRL1 + 20, 32'h4);
      wait_idle("sink on TCM6");
      model_handoff();
      tcm_st[5][8] = 1'b1;
      tcm_st[5][6] = 1'b1;
      tcm_st[4][8] = 1'b1;
      wr_cfg(R_TCM_IRQ_EN, 32'h1 << 6);
      rd_check(R_TCM_IRQ_EN, 32'h1 << 6);
      wr_cfg(R_TCM_IRQ_EN, 32'hFFFF_FFFF);
      rd_check(R_TCM_IRQ_EN, 32'hDFF);
      wr_cfg(R_TCM_IRQ_EN, 32'h1 << 6);
      repeat (5) @(posedge pclk);
      model_tcm_defects();
      wr(R_TCM_ALARM1 + 20, 32'hFFF);
      rd_check(R_TCM_ALARM1 + 20, 32'h140);
      rd_check(R_TCM_ALARM1 + 16, 0);
      check(irq == 1'b1, "irq low during BDI of level 6");
      tcm_st[5][8] = 1'b0;
      tcm_st[5][6] = 1'b0;
      tcm_st[4][8] = 1'b0;
      repeat (5) @(posedge pclk);
      clear_tcm_alarms();
      repeat (2) @(posedge pclk);
      check(irq == 1'b0, "irq high after BDI of level 6 ended and was cleared");
      wr_cfg(R_TCM_IRQ_EN, 0);
      wr_cfg(R_TCM_CTRL1 + 20, 0);
      wait_idle("transparent TCM6");
      model_handoff();

      // trace mismatch of any layer sets TTI_ALARM, whatever the level's mode
      tti_tim = 8'h81;
      repeat (5) @(posedge pclk);
      m_tti_alarm = 32'h81;
      wr(R_TTI_ALARM, 32'h3FF);
      rd_check(R_TTI_ALARM, 32'h81);
      rd_check(R_TCM_STATUS1 + 20, 0);
      tti_tim = 0;
      repeat (5) @(posedge pclk);
      clear_tcm_alarms();
      check_all_regs("after the tandem connection alarms");
    endtask

    task release_mg_reset();
      @(posedge pclk);
      #0.05;
      presetn_ext = 1'b1;
    endtask

    task test_first_access_after_mg_reset(input string what, input bit cfg_busy);
      logic [31:0] d;
      bit err;
      // Edges 1 and 2 are still in reset, and edges 3 and 4 see registers but no datapath.
      release_mg_reset();
      rd(R_CTRL, d, err);
      check(err && d == 0, $sformatf("%s: access on edge 2 accepted", what));
      wr(R_CMD, CMD_SNAPSHOT, 1);
      rd_check(R_CTRL, 32'h4);
      rd_check(R_STATUS, status_expected(0, cfg_busy, 1));
    endtask

    task test_registers();
      logic [31:0] d;
      bit err;
      logic [31:0] v;
      // every RW register with random data, read back through the model
      for (int pass = 0; pass < 3; pass++) begin
        wr_cfg(R_CTRL, $urandom());
        wr_cfg(R_LOF_THR, $urandom());
        wr_cfg(R_LOM_THR, $urandom());
        wr_cfg(R_MISMATCH, $urandom());
        wr_cfg(R_TX_AID, $urandom());
        wr_cfg(R_RX_AID, $urandom());
        wr_cfg(R_LOAD_CTR_LO, $urandom());
        wr_cfg(R_LOAD_CTR_HI, $urandom());
        wr_cfg(R_IRQ_EN, 0);
        for (int k = 0; k < LEVELS; k++) wr_cfg(R_TCM_CTRL1 + 4 * k, $urandom());
        wr_cfg(R_SM_TTI_CTRL, $urandom());
        wr_cfg(R_PM_TTI_CTRL, $urandom());
        wr_cfg(R_TTI_ADDR, $urandom());
        wr_cfg(R_TTI_WDATA, $urandom());
        wr_cfg(R_TCM_IRQ_EN, 0);
        check_all_regs("walk");
        wait_idle("configuration");
        model_handoff();
        check_cfg("after handoff");
      end

      // two writes in quick succession end with the second set in the datapath
      wr_cfg(R_TX_AID, 32'h1111_2222);
      wr_cfg(R_TX_AID, 32'h3333_4444);
      wr_cfg(R_CTRL, 32'h0000_0005);
      wait_idle("back-to-back configuration");
      model_handoff();
      check_cfg("back-to-back writes");

      // status and lane lock from the datapath
      for (int pass = 0; pass < 4; pass++) begin
        st_bits = $urandom() & 32'hF33FF;
        st_lane_lock = $urandom();
        m_alarm[9:0] |= defects_of(st_bits);
        repeat (4) @(posedge pclk);
        rd_check(R_STATUS, status_expected(0, 0, 1));
        rd_check(R_LANE_LOCK, {12'h0, st_lane_lock});
      end
      st_bits = 20'h1;
      repeat (4) @(posedge pclk);

      // refusals
      wr(12'h008, 1, 1);
      wr(12'h02C, 1, 1);
      wr(12'h088, 1, 1);
      wr(12'h158, 1, 1);
      wr(12'h27C, 1, 1);
      wr(12'h298, 1, 1);
      wr(12'h248, 1, 1);
      wr(12'h338, 1, 1);
      rd_check(12'h27C, 0, 1);
      rd_check(12'h338, 0, 1);
      rd_check(12'h2FC, 0, 1);
      wr(12'hFFC, 1, 1);
      rd_check(12'h008, 0, 1);
      rd_check(12'h1D0, 0, 1);
      rd_check(12'h011, 0, 1);
      wr(12'h012, 32'h5, 1);
      wr(R_ID, 1, 1);
      wr(R_VERSION, 1, 1);
      wr(R_STATUS, 1, 1);
      wr(R_LANE_LOCK, 1, 1);
      wr(R_CNT0, 1, 1);
      wr(R_PRBS0 + 8, 1, 1);
      wr(R_VAL0 + 4, 1, 1);
      rd_check(R_CMD, 0, 1);
      rd_check(R_INJECT, 0, 1);
      for (int k = 0; k < 8; k++) rd_check(R_KEY0 + 4 * k, 0, 1);
      apb(1'b1, R_CTRL, 32'h0000_0100, 4'h3, d, err);
      check(err, "partial write accepted");
      rd_check(R_CTRL, m_ctrl);
      pprot = 3'b111;
      rd_check(R_ID, 32'h4B444F54);
      pprot = 3'b000;
      wr(R_CMD, 32'h0, 1);
      wr(R_CMD, CMD_SNAPSHOT | CMD_ZEROIZE, 1);
      wr(R_INJECT, 32'h0, 1);
      wr(R_INJECT, 32'hFF00_0000, 1);
      wr(R_TTI_RDATA, 1, 1);
      wr(R_TTI_STATUS, 1, 1);
      wr(R_TCM_STATUS1 + 8, 1, 1);
      wr(R_DM_RESULT1 + 20, 1, 1);
      wr(R_TCM_CNT0 + 12, 1, 1);
      check_all_regs("after refusals");
    endtask

    task test_keys();
      logic [255:0] key;
      int n;
      st_bits[10] = 1'b0;
      st_bits[11] = 1'b1;
      repeat (4) @(posedge pclk);

      // stage, check nothing reads back, load transmit slot 1
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      wr_cfg(R_LOAD_CTR_LO, 32'h0000_0005);
      wr_cfg(R_LOAD_CTR_HI, 32'hA5A5_0001);
      for (int k = 0; k < 8; k++) rd_check(R_KEY0 + 4 * k, 0, 1);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      key = m_key;
      n   = loads.size();
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      rd_check(R_STATUS, status_expected(1, 0, 1));
      wait_idle("key load");
      check(loads.size() == n + 1, "no key load pulse");
      if (loads.size() == n + 1) begin
        check(
            !loads[n].rx && loads[n].slot && loads[n].key == key && loads[n].ctr == 64'hA5A5_0001_0000_0005,
            "transmit key load carried the wrong key, slot or counter");
      end
      rd_check(R_STATUS, status_expected(0, 0, 1));
      rd_check(R_LOAD_CTR_LO, 0);
      rd_check(R_LOAD_CTR_HI, 0);
      check(key_ld_key == 0 && key_ld_ctr == 0, "key still on the load bus after the load");

      // the staging was cleared: a receive load now carries zeros, into the active receive slot
      wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX | CMD_SLOT1);
      wait_idle("receive key load");
      check(
          loads.size() == n + 2 && loads[n+1].rx && loads[n+1].slot && loads[n+1].key == 0 &&
            loads[n+1].ctr == 0,
          "receive load after a load did not carry cleared staging");

      // the active transmit slot is refused while it holds a key, and keeps the staging
      wr_cfg(R_KEY0 + 12, 32'hDEAD_BEEF);
      st_bits[13:12] = 2'b11;
      repeat (4) @(posedge pclk);
      wr(R_CMD, CMD_KEY_LOAD, 1);
      st_bits[10] = 1'b1;
      repeat (4) @(posedge pclk);
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1, 1);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      st_bits[13:12] = 2'b00;
      repeat (4) @(posedge pclk);

      // a busy key engine is refused for its own direction only
      st_bits[18] = 1'b1;
      repeat (4) @(posedge pclk);
      wr(R_CMD, CMD_KEY_LOAD, 1);
      st_bits[18] = 1'b0;
      st_bits[19] = 1'b1;
      repeat (4) @(posedge pclk);
      wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX, 1);
      st_bits[19] = 1'b0;
      repeat (4) @(posedge pclk);
      check(loads.size() == n + 2, "a refused load pulsed");

      // transmit slot 0 while slot 1 is active
      key = m_key;
      wr(R_CMD, CMD_KEY_LOAD);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      // a second command while the first is in flight is refused
      wr(R_INJECT, 32'h1, 1);
      wait_idle("second transmit load");
      check(loads.size() == n + 3 && !loads[n+2].rx && !loads[n+2].slot && loads[n+2].key == key,
            "transmit load of slot 0");

      // zeroize clears the staging and pulses once
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      wr_cfg(R_LOAD_CTR_LO, 32'h77);
      n = zeroizes;
      wr(R_CMD, CMD_ZEROIZE);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      wait_idle("zeroize");
      check(zeroizes == n + 1, "zeroize did not pulse once");
      rd_check(R_STATUS, status_expected(0, 0, 1));
      rd_check(R_LOAD_CTR_LO, 0);

      // the active transmit slot may be loaded while it holds no key
      n = loads.size();
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, 32'h1000_0000 + k);
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      wait_idle("load of the empty active slot");
      check(loads.size() == n + 1 && !loads[n].rx && loads[n].slot,
            "empty active transmit slot not loaded");

      // error insertion, all requested lines in one cycle
      for (int b = 0; b < INJ_BITS; b++) inj_pulses[b] = 0;
      wr(R_INJECT, 32'h5_5555);
      wait_idle("inject");
      wr(R_INJECT, 32'h2_AAAA);
      wait_idle("inject");
      for (int b = 0; b < INJ_BITS; b++)
        check(inj_pulses[b] == 1, $sformatf("injection line %0d pulsed %0d times", b, inj_pulses[b]
              ));
      check(inj_last == 19'h2_AAAA, "injection lines not pulsed together");
    endtask

    // A load of the transmit slot switched away from is refused while that slot's own in-use bit
    // is set, which STATUS shows as TX_SLOT_DRAIN. Receive loads and the active slot keep their rules.
    task test_drain();
      logic [31:0] s;
      bit err;
      int n = loads.size();
      st_bits[10] = 1'b1;
      st_bits[13:12] = 2'b11;
      st_in_use = 2'b11;
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      repeat (4) @(posedge pclk);
      rd(R_STATUS, s, err);
      check(!err && s[ST_TX_SLOT_DRAIN], "TX_SLOT_DRAIN clear while transmit slot 0 drains");
      rd_check(R_STATUS, status_expected(0, 0, 1));
      wr(R_CMD, CMD_KEY_LOAD, 1);
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1, 1);
      wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      wait_idle("receive load while transmit slot 0 drains");
      check(loads.size() == n + 1 && loads[n].rx && !loads[n].slot,
            "receive load refused while a transmit slot drains");

      // the active slot's own bit does not drain it, so the other slot loads
      st_bits[10] = 1'b0;
      st_in_use   = 2'b01;
      repeat (4) @(posedge pclk);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
      wait_idle("load of the idle transmit slot");
      check(loads.size() == n + 2 && !loads[n+1].rx && loads[n+1].slot,
            "idle transmit slot 1 not loaded");

      // slot 0 drains after a switch to slot 1, and loads once its bit clears
      st_bits[10] = 1'b1;
      repeat (4) @(posedge pclk);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      wr(R_CMD, CMD_KEY_LOAD, 1);
      st_in_use = 2'b00;
      repeat (4) @(posedge pclk);
      rd(R_STATUS, s, err);
      check(!err && !s[ST_TX_SLOT_DRAIN], "TX_SLOT_DRAIN set after transmit slot 0 drained");
      wr(R_CMD, CMD_KEY_LOAD);
      wait_idle("load of the drained transmit slot");
      check(loads.size() == n + 3 && !loads[n+2].rx && !loads[n+2].slot,
            "drained transmit slot 0 not loaded");
      st_bits[10] = 1'b0;
      st_bits[13:12] = 2'b00;
      repeat (4) @(posedge pclk);
    endtask

    task test_snapshots();
      int row;
      logic [31:0] d;
      bit err;
      traffic = 1;
      tti_ecc_traffic = 1;
      repeat (50) @(posedge clk);

      // atomic snapshot with every counter moving
      snapshot(CMD_SNAPSHOT, zero_base, row, "snapshot");

      // a read of the bank during a snapshot is refused
      wr(R_CMD, CMD_SNAPSHOT);
      rd(R_CNT0, d, err);
      check(err, "bank read during a snapshot accepted");
      wait_idle("snapshot");

      // snapshot-and-clear, then a snapshot: the two banks add up to one running count
      snapshot(CMD_SNAPSHOT_CLEAR, zero_base, row, "snapshot and clear");
      for (int k = 0; k < ALL_COUNTERS; k++) base1[k] = bank[k];
      repeat (100) @(posedge clk);
      snapshot(CMD_SNAPSHOT, base1, row, "snapshot after clear");
      traffic = 0;
      tti_ecc_traffic = 0;
      repeat (20) @(posedge clk);
      repeat (12) @(posedge pclk);
      clear_tcm_alarms();
    endtask

    task pulse_event(input int k, input int gap);
      @(negedge clk);
      ev_alarm[k] = 1'b1;
      @(negedge clk);
      ev_alarm[k] = 1'b0;
      repeat (gap - 1) @(negedge clk);
      if (gap > 0) begin
        ev_alarm[k] = 1'b1;
        @(negedge clk);
        ev_alarm[k] = 1'b0;
      end
    endtask

    task test_alarms();
      logic [31:0] d;
      bit err;
      int delivered;
      st_bits = 20'h1;
      repeat (6) @(posedge pclk);
      wr(R_ALARM, 32'hFFF_FFFF);
      m_alarm = 0;
      rd_check(R_ALARM, 0);

      // an event sets its bit, W1C clears it, irq follows the enable
      wr_cfg(R_IRQ_EN, 32'h1 << AL_SKEW_ERR);
      pulse_event(0, 0);
      repeat (12) @(posedge pclk);
      m_alarm[AL_SKEW_ERR] = 1;
      rd_check(R_ALARM, m_alarm);
      check(irq == 1'b1, "irq low with an enabled alarm");
      wr(R_ALARM, 32'h1 << AL_FAS_ERR);
      rd_check(R_ALARM, m_alarm);
      wr(R_ALARM, 32'h1 << AL_SKEW_ERR);
      m_alarm[AL_SKEW_ERR] = 0;
      rd_check(R_ALARM, m_alarm);
      @(posedge pclk);
      check(irq == 1'b0, "irq high after the clear");

      // a disabled alarm raises no interrupt
      pulse_event(9, 0);
      repeat (12) @(posedge pclk);
      m_alarm[19] = 1;
      rd_check(R_ALARM, m_alarm);
      check(irq == 1'b0, "irq from a disabled alarm");
      wr(R_ALARM, m_alarm);
      m_alarm   = 0;

      // two events a cycle apart both arrive, so a clear between them cannot lose the second
      delivered = deliveries[2];
      pulse_event(2, 1);
      repeat (40) @(posedge pclk);
      check(deliveries[2] == delivered + 2, $sformatf(
            "two events a cycle apart gave %0d deliveries", deliveries[2] - delivered));
      m_alarm[AL_FAS_ERR] = 1;
      rd_check(R_ALARM, m_alarm);
      wr(R_ALARM, m_alarm);
      m_alarm = 0;

      // the four security delay buffer events, each on its own bit
      for (int k = 14; k < 18; k++) begin
        pulse_event(k, 0);
        repeat (12) @(posedge pclk);
        m_alarm[10+k] = 1;
        rd_check(R_ALARM, m_alarm);
        wr(R_ALARM, 32'h1 << (10 + k));
        m_alarm[10+k] = 0;
        rd_check(R_ALARM, m_alarm);
      end

      // a defect bit cannot be cleared while the defect lasts
      wr_cfg(R_IRQ_EN, 32'h1 << AL_LOF);
      st_bits[2] = 1'b1;
      repeat (5) @(posedge pclk);
      m_alarm[AL_LOF] = 1;
      wr(R_ALARM, 32'h1 << AL_LOF);
      rd_check(R_ALARM, m_alarm);
      check(irq == 1'b1, "irq low during LOF");
      st_bits[2] = 1'b0;
      repeat (5) @(posedge pclk);
      wr(R_ALARM, 32'h1 << AL_LOF);
      m_alarm[AL_LOF] = 0;
      rd_check(R_ALARM, m_alarm);
      wr_cfg(R_IRQ_EN, 0);
    endtask

    task test_dp_reset();
      int row;
      logic [31:0] d;
      bit err;
      int n;
      // datapath reset in mid-traffic with a key load in flight
      alarm_quiet = 1;
      wr_cfg(R_CTRL, 32'h0000_0169);
      wr_cfg(R_RX_AID, 32'h5EED_0001);
      wait_idle("before datapath reset");
      model_handoff();
      wr_cfg(R_IRQ_EN, 32'h1 << AL_VERD_LOST);
      pulse_event(8, 0);
      repeat (12) @(posedge pclk);
      m_alarm[AL_VERD_LOST] = 1;
      st_bits[10] = 1'b0;
      repeat (4) @(posedge pclk);
      traffic = 1;
      repeat (30) @(posedge clk);
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      n = loads.size();
      wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      @(negedge clk);
      rst_n_ext = 1'b0;
      repeat (3) @(posedge pclk);
      model_dp_reset();
      check_cfg("during datapath reset");
      check(!key_ld_tx && !key_ld_rx && !zeroize && inj == 0,
            "command pulse during datapath reset");
      rd_check(R_STATUS, status_expected(0, 1, 0));
      rd_check(R_CNT0, 0, 1);
      wr(R_CMD, CMD_SNAPSHOT, 1);
      rd_check(R_ALARM, m_alarm);
      check(irq == 1'b1, "irq lost in datapath reset");
      check(loads.size() == n, "key load completed although the datapath was reset");
      repeat (6) @(posedge pclk);

      // first access after the release: registers kept, commands refused until DP_READY
      @(posedge pclk);
      #0.05;
      rst_n_ext = 1'b1;
      wr(R_CMD, CMD_SNAPSHOT, 1);
      check_all_regs("after datapath reset");
      wait_idle("after datapath reset");
      model_handoff();
      check_cfg("handoff after datapath reset");
      check(loads.size() == n, "aborted key load came out after the reset");

      // counters restarted from zero at the reset
      snapshot(CMD_SNAPSHOT, zero_base, row, "snapshot after datapath reset");
      traffic = 0;
      wr_cfg(R_IRQ_EN, 0);
      wr(R_ALARM, 32'hFFF_FFFF);
      m_alarm = 0;
    endtask

    // Counter reads across a datapath reset alone. The bank keeps its rows until pclk refuses its
    // reads, so a read served before DP_READY clears returns the bank from before the reset, never
    // zero or a mix. Once DP_READY sets again the bank reads zero until the next snapshot.
    task test_bank_dp_reset();
      real lead[8] = '{0.02, 0.35, 4.1, 9.97, 10.03, 16.4, 0.0, 0.0};
      bit quiet = alarm_quiet;
      int outcomes[3] = '{0, 0, 0};
      alarm_quiet = 1;
      lead[6] = 0.01 * $urandom_range(1, 999);
      lead[7] = 10.0 + 0.01 * $urandom_range(1, 999);

      for (int pass = 0; pass < 8; pass++) begin
        int row;
        logic [31:0] kept[BANK_WORDS];
        int rows[$];
        realtime edge0, asserted_at, released_at;
        bit released = 0;
        int phase = 0;
        int zero_reads = 0;
        int kept_reads = 0;

        // a bank with nonzero rows, while the counters run on
        traffic = 1;
        repeat (60) @(posedge clk);
        snapshot(CMD_SNAPSHOT, zero_base, row, "snapshot before the datapath reset");
        for (int w = 0; w < BANK_WORDS; w++) begin
          kept[w] = bank_word(w);
          if (kept[w] != 0) rows.push_back(w);
        end
        check(rows.size() >= BANK_WORDS / 2, $sformatf(
              "only %0d nonzero words in the bank before the datapath reset", rows.size()));
        rows.shuffle();

        // The first read completes on pclk edge 2, lead[pass] after the assertion. A lead under
        // one pclk cycle puts that read on the first edge of the reset, a longer one on the second.
        @(posedge pclk);
        edge0 = $realtime;
        fork
          begin
            #(20.0 - lead[pass]);
            rst_n_ext   = 1'b0;
            asserted_at = $realtime;
            repeat (6) @(posedge pclk);
            #(0.1 * $urandom_range(1, 99));
            rst_n_ext   = 1'b1;
            released_at = $realtime;
            released    = 1;
          end
          for (int n = 0; zero_reads < 2; n++) begin
            int w = rows[n%rows.size()];
            logic [31:0] d;
            bit err;
            realtime done_at;
            int after_assert, after_release;
            int seen;
            string what;
            rd(bank_addr(w), d, err);

            // the read returns 0.1 ns after the edge it completed on
            done_at = $realtime - 0.1;
            after_assert = $rtoi($ceil((done_at - asserted_at) / PCLK_PERIOD));
            after_release = released && done_at > released_at ?
                $rtoi($ceil((done_at - released_at) / PCLK_PERIOD)) : 0;
            what = $sformatf(
                "pass %0d: bank read %03x on pclk edge %0d of the %s gave %08x err %0d", pass,
                bank_addr(w), after_release ? after_release : after_assert,
                after_release ? "release" : "reset", d, err);

            // 0 the bank before the reset, 1 refused, 2 the cleared bank
            seen = !err && d == kept[w] ? 0 : err && d == 0 ? 1 : !err && d == 0 ? 2 : -1;
            if (seen == 0) kept_reads++;
            if (seen == 2) zero_reads++;
            if (seen >= 0) outcomes[seen]++;
            check(seen >= 0, $sformatf(
                  "%s, neither %08x from before the reset nor zero", what, kept[w]));
            check(seen < 0 || seen >= phase, $sformatf("%s after a read in a later state", what));
            if (seen > phase) phase = seen;

            // DP_READY clears on edge 2 or 3 of the reset and sets on edge 3 or 4 of the release
            if (after_release == 0) begin
              if (after_assert <= 2)
                check(seen == 0, $sformatf("%s, expected %08x", what, kept[w]));
              else if (after_assert >= 4) check(seen == 1, $sformatf("%s, expected pslverr", what));
            end else if (after_release <= 3) begin
              check(seen == 1, $sformatf("%s, expected pslverr", what));
            end else if (after_release >= 5) begin
              check(seen == 2, $sformatf("%s, expected zero", what));
            end
            check(n < 40, $sformatf("pass %0d: bank never read zero after the release", pass));
            if (n >= 40) zero_reads = 2;
          end
        join
        check(kept_reads > 0, $sformatf("pass %0d: no bank read served in the reset", pass));

        // every word of the bank reads zero until the next snapshot
        model_dp_reset();
        wait_idle("datapath reset under bank reads");
        model_handoff();
        check_cfg("after the datapath reset under bank reads");
        read_bank();
        for (int w = 0; w < BANK_WORDS; w++)
          check(bank_word(w) == 0, $sformatf(
                "pass %0d: bank word %03x reads %08x after the datapath reset", pass, bank_addr(w),
                bank_word(w)));
      end
      $display("bank reads across datapath resets: %0d kept, %0d refused, %0d zero", outcomes[0],
               outcomes[1], outcomes[2]);
      traffic = 0;
      alarm_quiet = quiet;
    endtask

    task test_mg_reset();
      int row;
      longint unsigned base[ALL_COUNTERS];
      logic [31:0] d;
      bit err;
      // management reset in mid-traffic: counters run on, configuration stays in the datapath
      wr_cfg(R_CTRL, 32'h0000_0013);
      wr_cfg(R_TX_AID, 32'hABCD_0123);
      wr_cfg(R_IRQ_EN, 32'h1 << AL_SKEW_ERR);
      wait_idle("before management reset");
      model_handoff();
      pulse_event(0, 0);
      repeat (12) @(posedge pclk);
      m_alarm[AL_SKEW_ERR] = 1;
      check(irq == 1'b1, "irq low before management reset");
      traffic = 1;
      snapshot(CMD_SNAPSHOT_CLEAR, zero_base, row, "clear before management reset");
      for (int k = 0; k < ALL_COUNTERS; k++) base[k] = bank[k];
      #3.1;
      presetn_ext = 1'b0;
      repeat (4) @(posedge pclk);
      check(irq == 1'b0, "irq high in management reset");
      rd(R_CTRL, d, err);
      check(err && d == 0, "access accepted in management reset");
      check_cfg("during management reset");
      repeat (4) @(posedge clk);
      model_mg_reset();
      test_first_access_after_mg_reset("management reset", 0);
      check_all_regs("after management reset");
      check_cfg("after management reset");

      // the counters were not cleared: the bank continues the running count
      snapshot(CMD_SNAPSHOT, base, row, "snapshot across management reset");
      traffic = 0;

      // the first configuration write hands over the whole set
      wr_cfg(R_RX_AID, 32'h0F0F_0F0F);
      wait_idle("first write after management reset");
      model_handoff();
      check_cfg("first write after management reset");
    endtask

    // a datapath reset at a sweep of delays after a key load
    task test_dp_reset_in_flight();
      int carried = 0;
      int dropped = 0;
      alarm_quiet = 1;
      for (int delay = 0; delay < 16; delay++) begin
        logic [255:0] key;
        int n;
        for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
        wr_cfg(R_LOAD_CTR_LO, delay);
        wait_idle("before the datapath reset sweep");
        key = m_key;
        n   = loads.size();
        wr(R_CMD, CMD_KEY_LOAD | CMD_DIR_RX);
        m_key = 0;
        m_key_staged = 0;
        m_load_ctr = 0;
        repeat (delay) @(posedge clk);
        #0.3;
        rst_n_ext = 1'b0;
        repeat (4) @(posedge pclk);
        model_dp_reset();
        check_cfg("in the datapath reset sweep");
        @(posedge pclk);
        #0.05;
        rst_n_ext = 1'b1;
        wait_idle("after the datapath reset sweep");
        model_handoff();
        check_cfg("after the datapath reset sweep");
        rd_check(R_STATUS, status_expected(0, 0, 1));
        check(loads.size() == n || loads.size() == n + 1, $sformatf(
              "delay %0d: %0d key loads", delay, loads.size() - n));
        if (loads.size() == n + 1) begin
          carried++;
          check(loads[n].rx && !loads[n].slot && loads[n].key == key && loads[n].ctr == 64'(delay),
                $sformatf("delay %0d: receive key load cut by the datapath reset", delay));
        end else begin
          dropped++;
        end
      end
      $display("datapath reset sweep: %0d loads carried out, %0d dropped", carried, dropped);
      check(carried > 0 && dropped > 0, $sformatf(
            "reset sweep carried %0d loads and dropped %0d", carried, dropped));
      alarm_quiet = 0;
    endtask

    // The datapath hold after a datapath reset, alone or with a management reset that ends later.
    // The first access starts right after the release, or two pclk cycles later so that it
    // completes on the edge after DP_READY sets, while the datapath is still held.
    task test_dp_hold(input bit with_mg_reset, input bit late_access);
      int clk_cycles = 0;
      int pclk_edges = 0;
      int edges_held = 0;
      int held_accesses = 0;
      bit released = 0;
      logic [31:0] d;
      bit err;
      realtime edge0;
      int last_clear = 0;
      int first_set = 1000;

      // a set that differs from the reset values in every field the top-level test uses
      alarm_quiet = 1;
      wr_cfg(R_CTRL, 32'h0000_0125);
      wr_cfg(R_LOF_THR, 32'h0003_0005);
      wr_cfg(R_LOM_THR, 32'h0004_0006);
      wait_idle("before the held reset");
      model_handoff();
      check_cfg("before the held reset");
      check(dp_hold === 1'b0, "datapath held in normal operation");

      @(negedge clk);
      #0.3;
      rst_n_ext = 1'b0;
      if (with_mg_reset) presetn_ext = 1'b0;
      #0.1;
      check(dp_hold === 1'b1, "no hold as the datapath reset asserts");
      repeat (6) @(posedge pclk);
      model_dp_reset();
      check_cfg("during the held reset");
      // A release in mid-cycle puts DP_READY on edge 3 and the end of the hold after edge 5.
      @(posedge pclk);
      edge0 = $realtime;
      #(late_access ? 5.0 : 0.1 * $urandom_range(1, 99));
      rst_n_ext = 1'b1;
      if (with_mg_reset) begin
        // the datapath stays held for as long as the registers are in reset
        repeat (8) @(posedge pclk);
        check(dp_hold === 1'b1, "hold ended while the management side was in reset");
        model_mg_reset();
        alarm_quiet = 1;
        release_mg_reset();
      end
      model_handoff();

      fork
        // clk side: reset values during the hold, the written set from its first free cycle
        begin
          while (!released) begin
            @(negedge clk);
            clk_cycles++;
            if (dp_hold) begin
              if (!with_mg_reset) check(cfg_lof_set == 16'h0A08, "hold without the reset values");
            end else begin
              released   = 1;
              edges_held = pclk_edges;
              check_cfg("first cycle after the hold");
            end
            check(clk_cycles < 100, "hold never ended");
            if (clk_cycles >= 100) released = 1;
          end
        end
        begin
          while (!released) begin
            @(posedge pclk);
            pclk_edges++;
          end
        end

        // APB side: every access that completes while the datapath is held sees CFG_BUSY
        begin
          if (late_access) begin
            repeat (2) @(posedge pclk);
            apb(1'b1, R_CMD, CMD_SNAPSHOT, 4'hF, d, err);
            check(dp_hold === 1'b1, "the access on pclk edge 4 completed after the hold");
            check(!err, "command refused on the edge after DP_READY set");
            held_accesses++;
          end
          while (dp_hold) begin
            int completed_on;
            rd(R_STATUS, d, err);
            if (!dp_hold) break;
            held_accesses++;
            if (with_mg_reset && err) begin
              check(d == 0, "read data with pslverr in the management reset");
            end else begin
              check(!err && d[ST_CFG_BUSY], $sformatf("STATUS %08x during the hold", d));
              check(d == status_expected(d[ST_CMD_BUSY], 1, d[ST_DP_READY]), $sformatf(
                    "STATUS %08x during the hold", d));
              // the read returns 0.1 ns after the edge it completed on
              completed_on = $rtoi(($realtime - edge0) / PCLK_PERIOD);
              if (d[ST_DP_READY]) first_set = completed_on < first_set ? completed_on : first_set;
              else last_clear = completed_on > last_clear ? completed_on : last_clear;
            end
          end
        end
      join

      $display(
          "datapath hold%s: ends %0d clk cycles after the release, after pclk edge %0d, %0d accesses completed in it",
          with_mg_reset ? " after both resets" : "", clk_cycles, edges_held, held_accesses);

      if (!with_mg_reset) begin
        hold_min = clk_cycles < hold_min ? clk_cycles : hold_min;
        hold_max = clk_cycles > hold_max ? clk_cycles : hold_max;
        hold_count++;
      end

      // the handoff is taken on the edge after DP_READY sets, offered on the next and lands before
      // the one after
      if (with_mg_reset)
        check(edges_held == 6, $sformatf("hold ended after pclk edge %0d of presetn", edges_held));
      else
        check(edges_held == 5 || edges_held == 6, $sformatf(
              "hold ended after pclk edge %0d of rst_n", edges_held));
      if (late_access)
        check(edges_held == 5, $sformatf(
              "late access on pclk edge 4, but the hold ended after edge %0d", edges_held));

      // STATUS shows DP_READY set from the edge two before the end of the hold
      if (!with_mg_reset)
        check(last_clear <= edges_held - 2 && first_set > edges_held - 2, $sformatf(
              "DP_READY clear on pclk edge %0d and set on edge %0d, hold ended after edge %0d",
              last_clear, first_set, edges_held));
      check(held_accesses > 0, "no access completed during the hold");
      wait_idle("after the hold");
      check_cfg("after the hold");
      check(dp_hold === 1'b0, "held after the handoff");
      alarm_quiet = 0;
    endtask

    // a management reset at a sweep of delays after a key load and a configuration write
    task test_mg_reset_in_flight();
      int carried = 0;
      int dropped = 0;
      alarm_quiet = 1;
      st_bits[10] = 1'b0;
      repeat (4) @(posedge pclk);
      for (int delay = 0; delay < 16; delay++) begin
        logic [255:0] key;
        logic [ 31:0] old_aid;
        logic [ 31:0] new_aid;
        logic [31:0] sent_ctrl, sent_lof, sent_lom, sent_mismatch, sent_rx_aid;
        int n;
        for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
        wr_cfg(R_LOAD_CTR_LO, delay);
        wr_cfg(R_LOAD_CTR_HI, 32'hC0DE_0000);
        wait_idle("before the reset sweep");
        key = m_key;
        old_aid = cfg_tx_aid;
        new_aid = $urandom();
        n = loads.size();
        wr_cfg(R_TX_AID, new_aid);
        sent_ctrl = m_ctrl;
        sent_lof = m_lof;
        sent_lom = m_lom;
        sent_mismatch = m_mismatch;
        sent_rx_aid = m_rx_aid;
        wr(R_CMD, CMD_KEY_LOAD | CMD_SLOT1);
        // The first eight resets land within one clk cycle of the accept, most of them before the
        // datapath has seen the request, and the rest up to seven cycles later.
        if (delay < 8) begin
          #(0.1 + 0.3 * delay);
        end else begin
          repeat (delay - 8) @(posedge clk);
          #0.3;
        end
        presetn_ext = 1'b0;
        repeat (4) @(posedge pclk);
        release_mg_reset();
        model_mg_reset();
        wait_idle("after the reset sweep");

        // the load came out once with what was written, or not at all
        check(loads.size() == n || loads.size() == n + 1, $sformatf(
              "delay %0d: %0d key loads", delay, loads.size() - n));
        if (loads.size() == n + 1) begin
          carried++;
          check(
              !loads[n].rx && loads[n].slot && loads[n].key == key &&
                    loads[n].ctr == {32'hC0DE_0000, 32'(delay)},
              $sformatf("delay %0d: key load cut by the management reset", delay));
        end else begin
          dropped++;
        end

        // the datapath kept a whole configuration, old or new
        check(cfg_tx_aid == old_aid || cfg_tx_aid == new_aid, $sformatf(
              "delay %0d: datapath AID %08x is neither old nor new", delay, cfg_tx_aid));
        if (cfg_tx_aid == new_aid) begin
          d_ctrl = sent_ctrl;
          d_lof = sent_lof;
          d_lom = sent_lom;
          d_mismatch = sent_mismatch;
          d_tx_aid = new_aid;
          d_rx_aid = sent_rx_aid;
        end
        check_cfg("after the reset sweep");
      end
      $display("management reset sweep: %0d loads carried out, %0d dropped", carried, dropped);
      check(carried > 0 && dropped > 0, $sformatf(
            "reset sweep carried %0d loads and dropped %0d", carried, dropped));
      alarm_quiet = 0;
    endtask
    // Window, commands and pulses of the key-exchange channel. Channel key loads go to kd_kex at
    // once, never through the datapath and never refused for CMD_BUSY or DP_READY.
    task test_kex_regs();
      logic [31:0] d;
      bit err;
      int n, m, u;
      logic [255:0] key;

      // window accesses pass in their access cycle, with offset, data and strobes
      n = kex_accesses.size();
      wr(R_KEX, 32'h1234_5678);
      rd_check(R_KEX, 32'h1234_5678 ^ 32'hC0FF_EE00);
      rd_check(R_KEX + 12'h0BC, 32'h1234_5678 ^ 32'hC0FF_EEBC);
      wr(R_KEX + 12'h0F0, 32'h1, 1);
      rd_check(R_KEX + 12'h0F0, 0, 1);
      apb(1'b1, R_KEX + 12'h014, 32'hCAFE_F00D, 4'h3, d, err);
      check(!err, "partial write to the window refused by kd_mgt");
      rd_check(R_KEX + 12'h002, 0, 1);
      wr(R_KEX + 12'h0FD, 32'h1, 1);
      check(kex_accesses.size() == n + 6, $sformatf("%0d window accesses passed, expected 6",
                                                     kex_accesses.size() - n));
      if (kex_accesses.size() == n + 6) begin
        check(kex_accesses[n].write && kex_accesses[n].addr == 8'h00 &&
                  kex_accesses[n].wdata == 32'h1234_5678 && kex_accesses[n].strb == 4'hF,
              "window write fields");
        check(!kex_accesses[n+2].write && kex_accesses[n+2].addr == 8'hBC, "window read offset");
        check(kex_accesses[n+5].addr == 8'h14 && kex_accesses[n+5].strb == 4'h3 &&
                  kex_accesses[n+5].wdata == 32'hCAFE_F00D, "window strobes");
      end
      rd_check(R_VERSION, 32'h0001_0002);

      // transmit and receive channel loads, with the staged key and LOAD_CTR
      for (int k = 0; k < 8; k++) wr_cfg(R_KEY0 + 4 * k, $urandom());
      wr_cfg(R_LOAD_CTR_LO, 32'h0000_0042);
      wr_cfg(R_LOAD_CTR_HI, 32'h0000_0007);
      key = m_key;
      n = loads.size();
      m = kex_loads_tx;
      wr(R_CMD, CMD_KEY_LOAD | CMD_KEY_CHAN | CMD_SLOT1);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      rd_check(R_STATUS, status_expected(0, 0, 1));
      rd_check(R_LOAD_CTR_LO, 0);
      check(kex_loads_tx == m + 1 && kex_last_key == key && kex_last_seq == 64'h7_0000_0042,
            "channel transmit load");
      wr_cfg(R_KEY0, 32'h0BAD_CAFE);
      key = m_key;
      m = kex_loads_rx;
      wr(R_CMD, CMD_KEY_LOAD | CMD_KEY_CHAN | CMD_DIR_RX);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      check(kex_loads_rx == m + 1 && kex_last_key == key && kex_last_seq == 0,
            "channel receive load");
      repeat (20) @(posedge clk);
      check(loads.size() == n, "a channel load reached the datapath");

      // kd_kex refuses a transmit load, never a receive one; the staging stays for the refusal
      wr_cfg(R_KEY0 + 4, 32'h5555_AAAA);
      kex_key_ld_refuse = 1'b1;
      m = kex_loads_tx;
      wr(R_CMD, CMD_KEY_LOAD | CMD_KEY_CHAN, 1);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      check(kex_loads_tx == m, "refused channel load pulsed");
      key = m_key;
      m = kex_loads_rx;
      wr(R_CMD, CMD_KEY_LOAD | CMD_KEY_CHAN | CMD_DIR_RX);
      m_key = 0;
      m_key_staged = 0;
      m_load_ctr = 0;
      check(kex_loads_rx == m + 1 && kex_last_key == key, "receive channel load refused");
      kex_key_ld_refuse = 1'b0;
      wr(R_CMD, CMD_KEY_LOAD | CMD_KEY_CHAN | CMD_SNAPSHOT, 1);

      // accepted while a datapath command is in flight
      m = kex_loads_tx;
      wr(R_CMD, CMD_SNAPSHOT);
      wr(R_CMD, CMD_KEY_LOAD | CMD_KEY_CHAN);
      wr(R_CMD, CMD_KEY_LOAD, 1);
      check(kex_loads_tx == m + 1, "channel load refused while CMD_BUSY");
      wait_idle("channel load beside a command");
      check(!kex_key_seen_idle, "staged key on the channel load bus outside a load");

      // zeroize and snapshots pulse kd_kex when accepted
      n = kex_zeroizes;
      m = kex_snaps;
      u = kex_snap_clears;
      wr(R_CMD, CMD_ZEROIZE);
      wait_idle("zeroize to the channel");
      wr(R_CMD, CMD_SNAPSHOT);
      wr(R_CMD, CMD_SNAPSHOT_CLEAR, 1);
      wait_idle("snapshot to the channel");
      wr(R_CMD, CMD_SNAPSHOT_CLEAR);
      wait_idle("snapshot clear to the channel");
      check(kex_zeroizes == n + 1 && kex_snaps == m + 1 && kex_snap_clears == u + 1,
            "zeroize or snapshot pulses to the channel");

      // INJECT bits 23:19 pulse kd_kex, and alone they leave the datapath alone
      for (int b = 0; b < INJ_BITS; b++) inj_pulses[b] = 0;
      wr(R_INJECT, 32'h0028_0000);
      rd_check(R_STATUS, status_expected(0, 0, 1));
      wr(R_INJECT, 32'h00D0_0001);
      rd_check(R_STATUS, status_expected(1, 0, 1));
      wr(R_INJECT, 32'h0008_0000, 1);
      wait_idle("inject to both");
      wr(R_INJECT, 32'hFF00_0000, 1);
      repeat (10) @(posedge clk);
      for (int b = 0; b < 5; b++)
        check(kex_inj_pulses[b] == 1, $sformatf("channel injection %0d pulsed %0d times", b,
                                                 kex_inj_pulses[b]));
      check(inj_pulses[0] == 1 && inj_last == 19'h1, "datapath injection beside the channel one");
      for (int b = 1; b < INJ_BITS; b++) check(inj_pulses[b] == 0, "datapath injection from a channel bit");

      // the channel interrupt joins the block's
      check(!irq, "irq set before the channel asks");
      kex_irq = 1'b1;
      #0.1;
      check(irq, "channel interrupt not on irq");
      kex_irq = 1'b0;
    endtask

    // Channel words across the boundary in both directions, steady, starved, and through each
    // reset, with the latency and handshake time measured.
    task kex_start(input bit tx, input bit rx);
      kex_tx_en     = tx;
      kex_rx_en     = rx;
      kex_source_on = 1;
      gcc_frames_on = 1;
    endtask

    task kex_settle();
      repeat (400) @(posedge clk);
    endtask

    task test_kex_words();
      int n, u;
      gcc_period = 60;
      check(!kex_line_ready || presetn, "line ready in reset");
      check(kex_line_ready, "line not ready at the start");

      // the buffer fills after the enable without an underrun, then every frame takes a word
      kex_start(1, 1);
      kex_settle();
      check(gcc_underruns_expected == 0 && kex_underruns == 0, "underrun before the first word");
      check(gcc_words > 4 && gcc_flags <= 2, $sformatf("words %0d flags %0d after the start",
                                                      gcc_words, gcc_flags));
      n = gcc_words;
      repeat (3000) @(posedge clk);
      check(gcc_words >= n + 45 && gcc_lost == 0, $sformatf("steady words %0d, lost %0d",
                                                          gcc_words - n, gcc_lost));

      // the source stops: the buffer drains, then every frame sends flags with one underrun each
      kex_source_on = 0;
      n = gcc_flags;
      repeat (600) @(posedge clk);
      kex_source_on = 1;
      kex_settle();
      check(gcc_flags > n + 4 && kex_underruns == gcc_underruns_expected && kex_underruns > 4,
            $sformatf("flags %0d, underruns %0d expected %0d", gcc_flags - n, kex_underruns,
                      gcc_underruns_expected));

      // tx_en low flushes the buffer and sends nothing, and the first frames after it rises
      // raise no underrun
      u = kex_underruns;
      kex_tx_en = 1'b0;
      repeat (10) @(posedge clk);
      check(!gcc_tx_en && !gcc_tx_avail, "buffer kept with the channel off");
      n = gcc_words;
      repeat (300) @(posedge clk);
      check(gcc_words == n, "words sent with the channel off");
      // word 306 right after the enable, before any word can have crossed: flags, no underrun
      n = gcc_flags;
      kex_tx_en = 1'b1;
      @(posedge gcc_tx_en);
      @(negedge clk);
      gcc_count = gcc_period - 1;
      repeat (2) @(posedge clk);
      check(gcc_flags == n + 1, "no flags at word 306 right after the enable");
      kex_settle();
      check(kex_underruns == u && gcc_underruns_expected == u, "underrun after the enable rose");

      // a datapath reset in mid-stream: the line drops, the words in flight may be lost
      @(negedge clk);
      rst_n_ext = 1'b0;
      repeat (4) @(posedge pclk);
      check(!kex_line_ready, "line ready with the datapath in reset");
      repeat (4) @(posedge pclk);
      rst_n_ext = 1'b1;
      repeat (8) @(posedge pclk);
      check(kex_line_ready, "line not back after the datapath reset");
      wait_idle("datapath reset under channel traffic");
      model_dp_reset();
      model_handoff();
      u = kex_underruns;
      n = gcc_words;
      kex_settle();
      repeat (2000) @(posedge clk);
      check(gcc_words >= n + 30 && kex_underruns == u, $sformatf(
            "after the datapath reset: words %0d, underruns %0d", gcc_words - n, kex_underruns - u));

      // A management reset: the clk side keeps the enables it saw and sends flags, and kd_kex
      // comes back with the channel off. Nothing is delivered to a side in reset.
      n = gcc_flags;
      #2.3;
      presetn_ext = 1'b0;
      kex_tx_en = 1'b0;
      kex_rx_en = 1'b0;
      kex_source_on = 0;
      repeat (3) @(posedge pclk);
      check(gcc_tx_en && gcc_rx_en && !gcc_tx_avail, "enables or buffer lost in management reset");
      repeat (60) @(posedge clk);
      check(gcc_tx_en && gcc_flags > n, "no flags sent in management reset");
      release_mg_reset();
      model_mg_reset();
      repeat (8) @(posedge pclk);
      check(kex_line_ready, "line not back after the management reset");
      check(!gcc_tx_en && !gcc_rx_en, "enables not taken from kd_kex after its reset");
      wait_idle("management reset under channel traffic");
      u = kex_underruns;
      n = gcc_words;
      kex_start(1, 1);
      kex_settle();
      repeat (1000) @(posedge clk);
      check(gcc_words >= n + 15 && kex_underruns == u, $sformatf(
            "after the management reset: words %0d, underruns %0d", gcc_words - n,
            kex_underruns - u));

      // three receive items a cycle apart: the first crosses, the other two merge into a gap
      gcc_frames_on = 0;
      repeat (100) @(posedge clk);
      gcc_rx_check = 0;
      n = kex_rx_items;
      u = kex_rx_gaps;
      gcc_burst.push_back(32'h1111_1111);
      gcc_burst.push_back(32'h2222_2222);
      gcc_burst.push_back(32'h3333_3333);
      repeat (100) @(posedge clk);
      check(kex_rx_items == n + 2 && kex_rx_gaps == u + 1, $sformatf(
            "burst of three items gave %0d items and %0d gaps", kex_rx_items - n, kex_rx_gaps - u));
      gcc_rx_sent.delete();
      gcc_rx_check = 1;

      // done: everything off, and what was taken is on the line or lost to a reset
      kex_tx_en = 1'b0;
      kex_rx_en = 1'b0;
      kex_source_on = 0;
      repeat (100) @(posedge clk);
      check(kex_rx_items > 100, $sformatf("receive items %0d", kex_rx_items));
      $display("channel words %0d, flags %0d, lost to resets %0d, underruns %0d, items %0d lost %0d",
               gcc_words, gcc_flags, gcc_lost, kex_underruns, kex_rx_items, kex_rx_lost);
      $display("channel transmit take to buffer %.1f to %.1f ns, handshake every %.1f ns or more",
               kex_tx_lat_min, kex_tx_lat_max, kex_take_gap_min);
      $display("channel receive item to line_rx_valid %.1f to %.1f ns", kex_rx_lat_min,
               kex_rx_lat_max);
    endtask
  endclass

  mgt_sequences sequences = new();

  // The coverage build refuses the force below inside a class method (BLKANDNBLK on count_q),
  // so this test stays a module task.
  task automatic test_saturation();
    int row;
    longint unsigned base[ALL_COUNTERS];
    // counter 0 preset near the top must stop at 32 bits of ones
    force dut.u_cnt.g_cnt[0].count_q = 32'hFFFF_FF00;
    @(posedge clk);
    release dut.u_cnt.g_cnt[0].count_q;
    traffic = 1;
    repeat (40) @(posedge clk);
    traffic = 0;
    repeat (10) @(posedge clk);
    sequences.wr(R_CMD, CMD_SNAPSHOT);
    sequences.wait_idle("saturation");
    sequences.rd_check(R_CNT0, 32'hFFFF_FFFF);
    sequences.wr(R_CMD, CMD_SNAPSHOT_CLEAR);
    sequences.wait_idle("clear after saturation");
    for (int k = 0; k < ALL_COUNTERS; k++) cum[k] = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < ALL_COUNTERS; k++) zero_base[k] = 0;
    model_mg_reset();
    model_dp_reset();

    repeat (4) @(posedge pclk);
    rst_n_ext = 1'b1;
    repeat (2) @(posedge pclk);
    sequences.test_first_access_after_mg_reset("power-up", 1);
    sequences.wait_idle("power-up");
    check_cfg("power-up");

    sequences.test_registers();
    sequences.test_keys();
    sequences.test_drain();
    sequences.test_window();
    sequences.test_dm_start();
    sequences.test_tcm_status();
    sequences.test_tcm_alarms();
    sequences.test_snapshots();
    test_saturation();
    sequences.test_alarms();
    sequences.test_dp_reset();
    sequences.test_bank_dp_reset();
    sequences.test_mg_reset();
    sequences.test_mg_reset_in_flight();
    sequences.test_dp_reset_in_flight();
    for (int pass = 0; pass < 16; pass++) sequences.test_dp_hold(0, 0);
    sequences.test_dp_hold(0, 1);
    sequences.test_dp_hold(1, 0);
    sequences.test_kex_regs();
    sequences.test_kex_words();
    $display("datapath hold after rst_n alone: %0d to %0d clk cycles over %0d releases", hold_min,
             hold_max, hold_count);

    $display("checks %0d errors %0d, key loads %0d", checks, errors, loads.size());
    if (errors == 0) $display("KD-PASS tb_mgt");
    else $display("KD-FAIL tb_mgt: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $error("timeout");
    $finish;
  end

endmodule
