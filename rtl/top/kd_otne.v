// Kildare-OTNE: one OTU4 port, encrypting in both directions. The transmit
// chain frames the client ODU4, encrypts and authenticates its payload,
// adds SM overhead and FEC, scrambles and distributes it over 20 lanes;
// the receive chain undoes each step in reverse order. Both chains are
// fixed-delay pipelines with no backpressure, and only kd_mgt sees pclk.
module kd_otne (
    clk,
    rst_n,
    pclk,
    presetn,
    line_rx_valid,
    line_rx_data,
    line_tx_valid,
    line_tx_data,
    client_tx_valid,
    client_tx_sof,
    client_tx_data,
    client_rx_valid,
    client_rx_sof,
    client_rx_data,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_frm.vh"
  `include "kd_sec.vh"
  `include "kd_tcm.vh"
  /* verilator lint_on UNUSEDPARAM */

  // datapath clock and reset
  input wire clk;
  input wire rst_n;
  // management clock and reset
  input wire pclk;
  input wire presetn;
  // line side, lane l in bits [16l+15:16l]
  input wire line_rx_valid;
  input wire [KD_LANES*KD_LANE_W-1:0] line_rx_data;
  output wire line_tx_valid;
  output wire [KD_LANES*KD_LANE_W-1:0] line_tx_data;
  // client side
  input wire client_tx_valid;
  input wire client_tx_sof;
  input wire [KD_WORD_W-1:0] client_tx_data;
  output wire client_rx_valid;
  output wire client_rx_sof;
  output wire [KD_WORD_W-1:0] client_rx_data;
  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [11:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  localparam PRBS_ERR_W = KD_LANES * KD_PRBS_ERR_W;
  localparam KS_W = KD_AES_LANES * KD_BLK_W;
  localparam TIM_MODE_W = KD_TTI_RX_LAYERS * 2;
  localparam DM_RESULT_W = KD_TCM_LEVELS * KD_TCM_DM_W;
  localparam TCM_EV_W = KD_TCM_LEVELS * KD_TCM_BEI_W;

  // resets
  wire dp_rst_n;
  wire mg_rst_n;

  kd_rst_sync u_rst_sync_dp (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (dp_rst_n)
  );

  kd_rst_sync u_rst_sync_mg (
      .clk        (pclk),
      .rst_n_async(presetn),
      .rst_n_sync (mg_rst_n)
  );

  // configuration, commands and key loads from kd_mgt, all in clk
  wire                          cfg_secure;
  wire                          cfg_ais_on_fail;
  wire                          cfg_fec_corr_en;
  wire                          cfg_prbs_gen_en;
  wire                          cfg_prbs_chk_en;
  wire                          cfg_lpbk_ne;
  wire                          cfg_lpbk_fe;
  wire                          cfg_tx_slot;
  wire [          KD_AID_W-1:0] cfg_tx_aid;
  wire [          KD_AID_W-1:0] cfg_rx_aid;
  wire [      KD_PERSIST_W-1:0] cfg_lof_set;
  wire [      KD_PERSIST_W-1:0] cfg_lof_clr;
  wire [      KD_PERSIST_W-1:0] cfg_lom_set;
  wire [      KD_PERSIST_W-1:0] cfg_lom_clr;
  wire [                   3:0] cfg_mismatch_limit;
  wire                          dp_hold;
  wire                          key_ld_tx;
  wire                          key_ld_rx;
  wire                          key_ld_slot;
  wire [          KD_KEY_W-1:0] key_ld_key;
  wire [          KD_CTR_W-1:0] key_ld_ctr;
  wire                          zeroize;
  wire                          inj_sm_bip;
  wire                          inj_fec_sym;
  wire                          inj_tag;
  wire                          inj_lrx_ecc_single;
  wire                          inj_lrx_ecc_double;
  wire                          inj_fdec_ecc_single;
  wire                          inj_fdec_ecc_double;
  wire                          inj_stx_ecc_single;
  wire                          inj_stx_ecc_double;
  wire                          inj_srx_ecc_single;
  wire                          inj_srx_ecc_double;
  wire                          inj_tti_ecc_single;
  wire                          inj_tti_ecc_double;
  wire [     KD_TCM_LEVELS-1:0] inj_tcm_bip;

  // tandem connection and trail trace configuration and commands
  wire [     KD_TCM_LEVELS-1:0] cfg_tcm_tx_mode;
  wire [   2*KD_TCM_LEVELS-1:0] cfg_tcm_rx_mode;
  wire [   2*KD_TCM_LEVELS-1:0] cfg_tcm_dm_mode;
  wire [     KD_TCM_LEVELS-1:0] cfg_tcm_ais_en;
  wire [     KD_TCM_LEVELS-1:0] cfg_tcm_bdi_en;
  wire [     KD_TCM_LEVELS-1:0] cfg_tcm_tim_act;
  wire                          cfg_sm_tim_act;
  wire                          cfg_pm_tim_act;
  wire [        TIM_MODE_W-1:0] cfg_tim_mode;
  wire                          dm_start;
  wire [    KD_TCM_LEVEL_W-1:0] dm_level;
  wire                          win_wr;
  wire                          win_rd;
  wire                          win_validate;
  wire                          win_invalidate;
  wire [                   1:0] win_table;
  wire [                   2:0] win_layer;
  wire [                   5:0] win_byte;
  wire [                   7:0] win_wdata;
  wire                          win_done;
  wire [                   7:0] win_rdata;
  wire                          win_rvalid;
  wire                          win_runcorr;

  // transmit chain
  wire                          frm_txg_valid;
  wire [         KD_WORD_W-1:0] frm_txg_data;
  wire [           KD_SB_W-1:0] frm_txg_sb;
  wire                          sec_tx_valid;
  wire [         KD_WORD_W-1:0] sec_tx_data;
  wire [           KD_SB_W-1:0] sec_tx_sb;
  wire                          ohp_smt_valid;
  wire [         KD_WORD_W-1:0] ohp_smt_data;
  wire [           KD_SB_W-1:0] ohp_smt_sb;
  wire                          tcm_tx_valid;
  wire [         KD_WORD_W-1:0] tcm_tx_data;
  wire [           KD_SB_W-1:0] tcm_tx_sb;
  wire                          fenc_valid;
  wire [         KD_WORD_W-1:0] fenc_data;
  wire [           KD_SB_W-1:0] fenc_sb;
  wire                          frm_scr_valid;
  wire [         KD_WORD_W-1:0] frm_scr_data;
  wire [           KD_SB_W-1:0] frm_scr_sb;

  // receive chain
  wire                          ltx_rx_valid;
  wire [         KD_WORD_W-1:0] ltx_rx_data;
  wire                          lrx_valid;
  wire [         KD_WORD_W-1:0] lrx_data;
  wire [           KD_SB_W-1:0] lrx_sb;
  wire                          frm_rx_valid;
  wire [         KD_WORD_W-1:0] frm_rx_data;
  wire [           KD_SB_W-1:0] frm_rx_sb;
  wire                          fdec_valid;
  wire [         KD_WORD_W-1:0] fdec_data;
  wire [           KD_SB_W-1:0] fdec_sb;
  wire                          ohp_smr_valid;
  wire [         KD_WORD_W-1:0] ohp_smr_data;
  wire [           KD_SB_W-1:0] ohp_smr_sb;
  wire                          tcm_rx_valid;
  wire [         KD_WORD_W-1:0] tcm_rx_data;
  wire [           KD_SB_W-1:0] tcm_rx_sb;
  wire                          sec_rx_valid;
  wire [         KD_WORD_W-1:0] sec_rx_data;
  wire [           KD_SB_W-1:0] sec_rx_sb;
  wire                          sec_rx_ais_req;

  // transmit security engines
  wire [      KD_AES_LANES-1:0] aes_tx_blk_valid;
  wire [              KS_W-1:0] aes_tx_blk_ctr;
  wire [      KD_AES_LANES-1:0] aes_tx_blk_slot;
  wire [      KD_AES_LANES-1:0] aes_tx_ks_valid;
  wire [              KS_W-1:0] aes_tx_ks;
  wire [          KD_SLOTS-1:0] aes_tx_slot_ready;
  wire                          aes_tx_busy;
  wire                          aes_tx_hkey_valid;
  wire                          aes_tx_hkey_slot;
  wire [          KD_BLK_W-1:0] aes_tx_hkey;
  wire [          KD_SLOTS-1:0] ghs_tx_slot_ready;
  wire                          ghs_tx_in_valid;
  wire [         KD_WIDX_W-1:0] ghs_tx_in_widx;
  wire [         KD_WORD_W-1:0] ghs_tx_in_data;
  wire                          ghs_tx_in_start;
  wire                          ghs_tx_in_end;
  wire                          ghs_tx_in_abort;
  wire                          ghs_tx_in_slot;
  wire                          ghs_tx_aad_valid;
  wire [          KD_BLK_W-1:0] ghs_tx_aad_data;
  wire                          ghs_tx_hash_valid;
  wire [          KD_BLK_W-1:0] ghs_tx_hash;

  // receive security engines
  wire [      KD_AES_LANES-1:0] aes_rx_blk_valid;
  wire [              KS_W-1:0] aes_rx_blk_ctr;
  wire [      KD_AES_LANES-1:0] aes_rx_blk_slot;
  wire [      KD_AES_LANES-1:0] aes_rx_ks_valid;
  wire [              KS_W-1:0] aes_rx_ks;
  wire [          KD_SLOTS-1:0] aes_rx_slot_ready;
  wire                          aes_rx_busy;
  wire                          aes_rx_hkey_valid;
  wire                          aes_rx_hkey_slot;
  wire [          KD_BLK_W-1:0] aes_rx_hkey;
  wire [          KD_SLOTS-1:0] ghs_rx_slot_ready;
  wire                          ghs_rx_in_valid;
  wire [         KD_WIDX_W-1:0] ghs_rx_in_widx;
  wire [         KD_WORD_W-1:0] ghs_rx_in_data;
  wire                          ghs_rx_in_start;
  wire                          ghs_rx_in_end;
  wire                          ghs_rx_in_abort;
  wire                          ghs_rx_in_slot;
  wire                          ghs_rx_aad_valid;
  wire [          KD_BLK_W-1:0] ghs_rx_aad_data;
  wire                          ghs_rx_hash_valid;
  wire [          KD_BLK_W-1:0] ghs_rx_hash;

  // tandem connections: calculators, trail trace bytes and the squelch request
  wire [                   7:0] ohp_smt_bip;
  wire [                   7:0] ohp_smr_bip;
  wire                          ohp_smr_bip_ok;
  wire                          tcm_ais_req;
  wire                          tti_tx_valid;
  wire [                   7:0] tti_tx_mfas;
  wire [KD_TTI_TX_LAYERS*8-1:0] tti_tx_bytes;
  wire                          tcm_rx_tti_valid;
  wire [                   7:0] tcm_rx_tti_mfas;
  wire [KD_TTI_RX_LAYERS*8-1:0] tcm_rx_tti_bytes;

  // status levels
  wire [          KD_LANES-1:0] st_lane_lock;
  wire                          st_lane_align;
  wire                          st_oof;
  wire                          st_lof;
  wire                          st_oom;
  wire                          st_lom;
  wire                          st_ais;
  wire                          st_lck;
  wire                          st_oci;
  wire                          st_sm_bdi;
  wire                          st_pm_bdi;
  wire                          st_tx_slot_active;
  wire [          KD_SLOTS-1:0] st_tx_slot_in_use;
  wire                          st_rx_slot_active;
  wire [                   1:0] st_rx_state;
  wire [          KD_SLOTS-1:0] st_tx_slot_ready;
  wire [          KD_SLOTS-1:0] st_rx_slot_ready;
  wire [          KD_CTR_W-1:0] val_tx_ctr0;
  wire [          KD_CTR_W-1:0] val_tx_ctr1;
  wire [          KD_CTR_W-1:0] val_rx_floor0;
  wire [          KD_CTR_W-1:0] val_rx_floor1;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_ltc;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_ais;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_lck;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_oci;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_iae;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_biae;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_bdi;
  wire [     KD_TCM_LEVELS-1:0] st_tcm_tsf;
  wire [     KD_TCM_LEVELS-1:0] st_dm_running;
  wire [     KD_TCM_LEVELS-1:0] st_dm_done;
  wire [     KD_TCM_LEVELS-1:0] st_dm_failed;
  wire [       DM_RESULT_W-1:0] val_dm_result;
  wire [  KD_TTI_RX_LAYERS-1:0] st_tti_tim;
  wire [  KD_TTI_TX_LAYERS-1:0] st_tti_tx_valid;
  wire [  KD_TTI_RX_LAYERS-1:0] st_tti_exp_valid;
  wire [  KD_TTI_RX_LAYERS-1:0] st_tti_rx_valid;

  // events and counter increments
  wire [                   7:0] ev_fec_corr;
  wire [                   3:0] ev_fec_uncorr;
  wire [                   3:0] ev_sm_bip;
  wire [                   3:0] ev_sm_bei;
  wire [                   3:0] ev_pm_bip;
  wire [                   3:0] ev_pm_bei;
  wire                          ev_verd_pass;
  wire                          ev_verd_mismatch;
  wire                          ev_verd_replay;
  wire                          ev_verd_nokey;
  wire                          ev_verd_lost;
  wire                          ev_tx_smf;
  wire                          ev_tx_break;
  wire                          ev_sof_err;
  wire                          ev_mfas_err;
  wire                          ev_fas_err;
  wire                          ev_skew_err;
  wire                          ev_lane_slip;
  wire                          ev_lrx_ecc_corr;
  wire                          ev_lrx_ecc_uncorr;
  wire                          ev_fdec_ecc_corr;
  wire                          ev_fdec_ecc_uncorr;
  wire                          ev_stx_ecc_corr;
  wire                          ev_stx_ecc_uncorr;
  wire                          ev_srx_ecc_corr;
  wire                          ev_srx_ecc_uncorr;
  wire [        PRBS_ERR_W-1:0] ev_prbs_err;
  wire [          TCM_EV_W-1:0] ev_tcm_bip;
  wire [          TCM_EV_W-1:0] ev_tcm_bei;
  wire [     KD_TCM_LEVELS-1:0] ev_dm_done;
  wire [     KD_TCM_LEVELS-1:0] ev_dm_failed;
  wire                          ev_tti_ecc_corr;
  wire                          ev_tti_ecc_uncorr;

  // SM and PM trace mismatch with its consequent action enabled
  wire                          sm_tim_act = st_tti_tim[KD_TTI_LAYER_SM] && cfg_sm_tim_act;
  wire                          pm_tim_act = st_tti_tim[KD_TTI_LAYER_PM] && cfg_pm_tim_act;

  assign st_tx_slot_ready = aes_tx_slot_ready & ghs_tx_slot_ready;
  assign st_rx_slot_ready = aes_rx_slot_ready & ghs_rx_slot_ready;

  // key-exchange channel: kd_kex side in pclk, words in clk
  wire                kex_reg_req;
  wire                kex_reg_write;
  wire [         7:0] kex_reg_addr;
  wire [        31:0] kex_reg_wdata;
  wire [         3:0] kex_reg_strb;
  wire [        31:0] kex_reg_rdata;
  wire                kex_reg_err;
  wire                kex_key_ld_tx;
  wire                kex_key_ld_rx;
  wire [KD_KEY_W-1:0] kex_key_ld_key;
  wire [KD_CTR_W-1:0] kex_key_ld_seq;
  wire                kex_key_ld_refuse;
  wire                kex_zeroize;
  wire                kex_snap;
  wire                kex_snap_clear;
  wire                kex_inj_tag;
  wire                kex_inj_tx_single;
  wire                kex_inj_tx_double;
  wire                kex_inj_rx_single;
  wire                kex_inj_rx_double;
  wire                kex_irq;
  wire                kex_tx_en;
  wire                kex_rx_en;
  wire [KD_GCC_W-1:0] kex_line_tx_word;
  wire                kex_line_tx_valid;
  wire                kex_line_tx_take;
  wire                kex_line_ready;
  wire                kex_line_tx_underrun;
  wire                kex_line_rx_valid;
  wire [KD_GCC_W-1:0] kex_line_rx_word;
  wire                kex_line_rx_gap;
  wire                gcc_tx_en;
  wire [KD_GCC_W-1:0] gcc_tx_word;
  wire                gcc_tx_avail;
  wire                gcc_tx_pop;
  wire                gcc_rx_en;
  wire                gcc_rx_valid;
  wire [KD_GCC_W-1:0] gcc_rx_word;
  wire                gcc_rx_gap;

  // key-exchange channel, wholly in pclk beside kd_mgt
  kd_kex u_kex (
      .pclk            (pclk),
      .presetn         (mg_rst_n),
      .reg_req         (kex_reg_req),
      .reg_write       (kex_reg_write),
      .reg_addr        (kex_reg_addr),
      .reg_wdata       (kex_reg_wdata),
      .reg_strb        (kex_reg_strb),
      .reg_rdata       (kex_reg_rdata),
      .reg_err         (kex_reg_err),
      .key_ld_tx       (kex_key_ld_tx),
      .key_ld_rx       (kex_key_ld_rx),
      .key_ld_key      (kex_key_ld_key),
      .key_ld_seq      (kex_key_ld_seq),
      .key_ld_refuse   (kex_key_ld_refuse),
      .zeroize         (kex_zeroize),
      .snap            (kex_snap),
      .snap_clear      (kex_snap_clear),
      .inj_tag         (kex_inj_tag),
      .inj_tx_single   (kex_inj_tx_single),
      .inj_tx_double   (kex_inj_tx_double),
      .inj_rx_single   (kex_inj_rx_single),
      .inj_rx_double   (kex_inj_rx_double),
      .irq             (kex_irq),
      .tx_en           (kex_tx_en),
      .rx_en           (kex_rx_en),
      .line_tx_word    (kex_line_tx_word),
      .line_tx_valid   (kex_line_tx_valid),
      .line_tx_take    (kex_line_tx_take),
      .line_ready      (kex_line_ready),
      .line_tx_underrun(kex_line_tx_underrun),
      .line_rx_valid   (kex_line_rx_valid),
      .line_rx_word    (kex_line_rx_word),
      .line_rx_gap     (kex_line_rx_gap)
  );

  // management
  kd_mgt u_mgt (
      .clk                 (clk),
      .rst_n               (dp_rst_n),
      .pclk                (pclk),
      .presetn             (mg_rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .cfg_secure          (cfg_secure),
      .cfg_ais_on_fail     (cfg_ais_on_fail),
      .cfg_fec_corr_en     (cfg_fec_corr_en),
      .cfg_prbs_gen_en     (cfg_prbs_gen_en),
      .cfg_prbs_chk_en     (cfg_prbs_chk_en),
      .cfg_lpbk_ne         (cfg_lpbk_ne),
      .cfg_lpbk_fe         (cfg_lpbk_fe),
      .cfg_tx_slot         (cfg_tx_slot),
      .cfg_tx_aid          (cfg_tx_aid),
      .cfg_rx_aid          (cfg_rx_aid),
      .cfg_lof_set         (cfg_lof_set),
      .cfg_lof_clr         (cfg_lof_clr),
      .cfg_lom_set         (cfg_lom_set),
      .cfg_lom_clr         (cfg_lom_clr),
      .cfg_mismatch_limit  (cfg_mismatch_limit),
      .cfg_tcm_tx_mode     (cfg_tcm_tx_mode),
      .cfg_tcm_rx_mode     (cfg_tcm_rx_mode),
      .cfg_tcm_dm_mode     (cfg_tcm_dm_mode),
      .cfg_tcm_ais_en      (cfg_tcm_ais_en),
      .cfg_tcm_bdi_en      (cfg_tcm_bdi_en),
      .cfg_tcm_tim_act     (cfg_tcm_tim_act),
      .cfg_sm_tim_act      (cfg_sm_tim_act),
      .cfg_pm_tim_act      (cfg_pm_tim_act),
      .cfg_tim_mode        (cfg_tim_mode),
      .dp_hold             (dp_hold),
      .key_ld_tx           (key_ld_tx),
      .key_ld_rx           (key_ld_rx),
      .key_ld_slot         (key_ld_slot),
      .key_ld_key          (key_ld_key),
      .key_ld_ctr          (key_ld_ctr),
      .zeroize             (zeroize),
      .inj_sm_bip          (inj_sm_bip),
      .inj_fec_sym         (inj_fec_sym),
      .inj_tag             (inj_tag),
      .inj_lrx_ecc_single  (inj_lrx_ecc_single),
      .inj_lrx_ecc_double  (inj_lrx_ecc_double),
      .inj_fdec_ecc_single (inj_fdec_ecc_single),
      .inj_fdec_ecc_double (inj_fdec_ecc_double),
      .inj_stx_ecc_single  (inj_stx_ecc_single),
      .inj_stx_ecc_double  (inj_stx_ecc_double),
      .inj_srx_ecc_single  (inj_srx_ecc_single),
      .inj_srx_ecc_double  (inj_srx_ecc_double),
      .inj_tti_ecc_single  (inj_tti_ecc_single),
      .inj_tti_ecc_double  (inj_tti_ecc_double),
      .inj_tcm_bip         (inj_tcm_bip),
      .dm_start            (dm_start),
      .dm_level            (dm_level),
      .win_wr              (win_wr),
      .win_rd              (win_rd),
      .win_validate        (win_validate),
      .win_invalidate      (win_invalidate),
      .win_table           (win_table),
      .win_layer           (win_layer),
      .win_byte            (win_byte),
      .win_wdata           (win_wdata),
      .win_done            (win_done),
      .win_rdata           (win_rdata),
      .win_rvalid          (win_rvalid),
      .win_runcorr         (win_runcorr),
      .st_lane_lock        (st_lane_lock),
      .st_lane_align       (st_lane_align),
      .st_oof              (st_oof),
      .st_lof              (st_lof),
      .st_oom              (st_oom),
      .st_lom              (st_lom),
      .st_ais              (st_ais),
      .st_lck              (st_lck),
      .st_oci              (st_oci),
      .st_sm_bdi           (st_sm_bdi),
      .st_pm_bdi           (st_pm_bdi),
      .st_tx_slot_active   (st_tx_slot_active),
      .st_rx_slot_active   (st_rx_slot_active),
      .st_rx_state         (st_rx_state),
      .st_tx_slot_ready    (st_tx_slot_ready),
      .st_rx_slot_ready    (st_rx_slot_ready),
      .st_tx_key_busy      (aes_tx_busy),
      .st_rx_key_busy      (aes_rx_busy),
      .st_tx_slot_in_use   (st_tx_slot_in_use),
      .val_tx_ctr0         (val_tx_ctr0),
      .val_tx_ctr1         (val_tx_ctr1),
      .val_rx_floor0       (val_rx_floor0),
      .val_rx_floor1       (val_rx_floor1),
      .st_tcm_ltc          (st_tcm_ltc),
      .st_tcm_ais          (st_tcm_ais),
      .st_tcm_lck          (st_tcm_lck),
      .st_tcm_oci          (st_tcm_oci),
      .st_tcm_iae          (st_tcm_iae),
      .st_tcm_biae         (st_tcm_biae),
      .st_tcm_bdi          (st_tcm_bdi),
      .st_tcm_tsf          (st_tcm_tsf),
      .st_dm_running       (st_dm_running),
      .st_dm_done          (st_dm_done),
      .st_dm_failed        (st_dm_failed),
      .val_dm_result       (val_dm_result),
      .st_tti_tim          (st_tti_tim),
      .st_tti_tx_valid     (st_tti_tx_valid),
      .st_tti_exp_valid    (st_tti_exp_valid),
      .st_tti_rx_valid     (st_tti_rx_valid),
      .ev_fec_corr         (ev_fec_corr),
      .ev_fec_uncorr       (ev_fec_uncorr),
      .ev_sm_bip           (ev_sm_bip),
      .ev_sm_bei           (ev_sm_bei),
      .ev_pm_bip           (ev_pm_bip),
      .ev_pm_bei           (ev_pm_bei),
      .ev_verd_pass        (ev_verd_pass),
      .ev_verd_mismatch    (ev_verd_mismatch),
      .ev_verd_replay      (ev_verd_replay),
      .ev_verd_nokey       (ev_verd_nokey),
      .ev_verd_lost        (ev_verd_lost),
      .ev_tx_smf           (ev_tx_smf),
      .ev_tx_break         (ev_tx_break),
      .ev_sof_err          (ev_sof_err),
      .ev_mfas_err         (ev_mfas_err),
      .ev_fas_err          (ev_fas_err),
      .ev_skew_err         (ev_skew_err),
      .ev_lane_slip        (ev_lane_slip),
      .ev_lrx_ecc_corr     (ev_lrx_ecc_corr),
      .ev_lrx_ecc_uncorr   (ev_lrx_ecc_uncorr),
      .ev_fdec_ecc_corr    (ev_fdec_ecc_corr),
      .ev_fdec_ecc_uncorr  (ev_fdec_ecc_uncorr),
      .ev_stx_ecc_corr     (ev_stx_ecc_corr),
      .ev_stx_ecc_uncorr   (ev_stx_ecc_uncorr),
      .ev_srx_ecc_corr     (ev_srx_ecc_corr),
      .ev_srx_ecc_uncorr   (ev_srx_ecc_uncorr),
      .ev_prbs_err         (ev_prbs_err),
      .ev_tcm_bip          (ev_tcm_bip),
      .ev_tcm_bei          (ev_tcm_bei),
      .ev_dm_done          (ev_dm_done),
      .ev_dm_failed        (ev_dm_failed),
      .ev_tti_ecc_corr     (ev_tti_ecc_corr),
      .ev_tti_ecc_uncorr   (ev_tti_ecc_uncorr),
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
      .kex_inj_tag         (kex_inj_tag),
      .kex_inj_tx_single   (kex_inj_tx_single),
      .kex_inj_tx_double   (kex_inj_tx_double),
      .kex_inj_rx_single   (kex_inj_rx_single),
      .kex_inj_rx_double   (kex_inj_rx_double),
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

  // Both inputs are ignored until the first configuration after a datapath reset has landed, so no
  // frame is built or checked on the reset values.
  wire run_client_tx_valid = client_tx_valid && !dp_hold;
  wire run_line_rx_valid = line_rx_valid && !dp_hold;

  // transmit: framing grid
  kd_frm u_frm (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .cfg_lof_set  (cfg_lof_set),
      .cfg_lof_clr  (cfg_lof_clr),
      .cfg_lom_set  (cfg_lom_set),
      .cfg_lom_clr  (cfg_lom_clr),
      .txg_in_valid (run_client_tx_valid),
      .txg_in_sof   (client_tx_sof),
      .txg_in_data  (client_tx_data),
      .txg_out_valid(frm_txg_valid),
      .txg_out_data (frm_txg_data),
      .txg_out_sb   (frm_txg_sb),
      .scr_in_valid (fenc_valid),
      .scr_in_data  (fenc_data),
      .scr_in_sb    (fenc_sb),
      .scr_out_valid(frm_scr_valid),
      .scr_out_data (frm_scr_data),
      .scr_out_sb   (frm_scr_sb),
      .rx_in_valid  (lrx_valid),
      .rx_in_data   (lrx_data),
      .rx_in_sb     (lrx_sb),
      .rx_out_valid (frm_rx_valid),
      .rx_out_data  (frm_rx_data),
      .rx_out_sb    (frm_rx_sb),
      .oof          (st_oof),
      .lof          (st_lof),
      .oom          (st_oom),
      .lom          (st_lom),
      .ev_sof_err   (ev_sof_err),
      .ev_mfas_err  (ev_mfas_err),
      .ev_fas_err   (ev_fas_err)
  );

  // transmit: encryption and authentication
  kd_sec_tx u_sec_tx (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .cfg_secure    (cfg_secure),
      .cfg_aid       (cfg_tx_aid),
      .cfg_slot      (cfg_tx_slot),
      .inj_tag       (inj_tag),
      .inj_ecc_single(inj_stx_ecc_single),
      .inj_ecc_double(inj_stx_ecc_double),
      .key_ld        (key_ld_tx),
      .key_ld_slot   (key_ld_slot),
      .key_ld_ctr    (key_ld_ctr),
      .zeroize       (zeroize),
      .in_valid      (frm_txg_valid),
      .in_data       (frm_txg_data),
      .in_sb         (frm_txg_sb),
      .out_valid     (sec_tx_valid),
      .out_data      (sec_tx_data),
      .out_sb        (sec_tx_sb),
      .slot_ready    (st_tx_slot_ready),
      .aes_blk_valid (aes_tx_blk_valid),
      .aes_blk_ctr   (aes_tx_blk_ctr),
      .aes_blk_slot  (aes_tx_blk_slot),
      .aes_ks_valid  (aes_tx_ks_valid),
      .aes_ks        (aes_tx_ks),
      .ghs_in_valid  (ghs_tx_in_valid),
      .ghs_in_widx   (ghs_tx_in_widx),
      .ghs_in_data   (ghs_tx_in_data),
      .ghs_in_start  (ghs_tx_in_start),
      .ghs_in_end    (ghs_tx_in_end),
      .ghs_in_abort  (ghs_tx_in_abort),
      .ghs_in_slot   (ghs_tx_in_slot),
      .ghs_aad_valid (ghs_tx_aad_valid),
      .ghs_aad_data  (ghs_tx_aad_data),
      .ghs_hash_valid(ghs_tx_hash_valid),
      .ghs_hash      (ghs_tx_hash),
      .slot_active   (st_tx_slot_active),
      .slot_in_use   (st_tx_slot_in_use),
      .ctr0          (val_tx_ctr0),
      .ctr1          (val_tx_ctr1),
      .ev_smf        (ev_tx_smf),
      .ev_break      (ev_tx_break),
      .ev_ecc_corr   (ev_stx_ecc_corr),
      .ev_ecc_uncorr (ev_stx_ecc_uncorr)
  );

  kd_aes u_aes_tx (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld_tx),
      .key_ld_slot(key_ld_slot),
      .key_ld_key (key_ld_key),
      .busy       (aes_tx_busy),
      .slot_ready (aes_tx_slot_ready),
      .blk_valid  (aes_tx_blk_valid),
      .blk_ctr    (aes_tx_blk_ctr),
      .blk_slot   (aes_tx_blk_slot),
      .ks_valid   (aes_tx_ks_valid),
      .ks         (aes_tx_ks),
      .hkey_valid (aes_tx_hkey_valid),
      .hkey_slot  (aes_tx_hkey_slot),
      .hkey       (aes_tx_hkey)
  );

  kd_ghs u_ghs_tx (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .zeroize   (zeroize),
      .hkey_valid(aes_tx_hkey_valid),
      .hkey_slot (aes_tx_hkey_slot),
      .hkey      (aes_tx_hkey),
      .slot_ready(ghs_tx_slot_ready),
      .in_valid  (ghs_tx_in_valid),
      .in_widx   (ghs_tx_in_widx),
      .in_data   (ghs_tx_in_data),
      .in_start  (ghs_tx_in_start),
      .in_end    (ghs_tx_in_end),
      .in_abort  (ghs_tx_in_abort),
      .in_slot   (ghs_tx_in_slot),
      .aad_valid (ghs_tx_aad_valid),
      .aad_data  (ghs_tx_aad_data),
      .hash_valid(ghs_tx_hash_valid),
      .hash      (ghs_tx_hash)
  );

  // overhead: transmit SM, receive SM, receive PM and consequent actions
  kd_ohp u_ohp (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .inj_sm_bip   (inj_sm_bip),
      .smt_in_valid (sec_tx_valid),
      .smt_in_data  (sec_tx_data),
      .smt_in_sb    (sec_tx_sb),
      .smt_out_valid(ohp_smt_valid),
      .smt_out_data (ohp_smt_data),
      .smt_out_sb   (ohp_smt_sb),
      .smt_bip      (ohp_smt_bip),
      .smr_in_valid (fdec_valid),
      .smr_in_data  (fdec_data),
      .smr_in_sb    (fdec_sb),
      .smr_out_valid(ohp_smr_valid),
      .smr_out_data (ohp_smr_data),
      .smr_out_sb   (ohp_smr_sb),
      .smr_bip      (ohp_smr_bip),
      .smr_bip_ok   (ohp_smr_bip_ok),
      .pmr_in_valid (sec_rx_valid),
      .pmr_in_data  (sec_rx_data),
      .pmr_in_sb    (sec_rx_sb),
      .pmr_ais_req  (sec_rx_ais_req),
      .tcm_ais_req  (tcm_ais_req),
      .sm_tim_act   (sm_tim_act),
      .pm_tim_act   (pm_tim_act),
      .cli_valid    (client_rx_valid),
      .cli_sof      (client_rx_sof),
      .cli_data     (client_rx_data),
      .lane_align   (st_lane_align),
      .lof          (st_lof),
      .lom          (st_lom),
      .st_ais       (st_ais),
      .st_lck       (st_lck),
      .st_oci       (st_oci),
      .st_sm_bdi    (st_sm_bdi),
      .st_pm_bdi    (st_pm_bdi),
      .ev_sm_bip    (ev_sm_bip),
      .ev_sm_bei    (ev_sm_bei),
      .ev_pm_bip    (ev_pm_bip),
      .ev_pm_bei    (ev_pm_bei),
      .gcc_rx_en    (gcc_rx_en)
  );

  // tandem connections, in line after the SM overhead in both directions
  kd_tcm u_tcm (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .cfg_tx_mode  (cfg_tcm_tx_mode),
      .cfg_rx_mode  (cfg_tcm_rx_mode),
      .cfg_dm_mode  (cfg_tcm_dm_mode),
      .cfg_ais_en   (cfg_tcm_ais_en),
      .cfg_bdi_en   (cfg_tcm_bdi_en),
      .cfg_tim_act  (cfg_tcm_tim_act),
      .dm_start     (dm_start),
      .dm_level     (dm_level),
      .inj_tcm_bip  (inj_tcm_bip),
      .tx_in_valid  (ohp_smt_valid),
      .tx_in_data   (ohp_smt_data),
      .tx_in_sb     (ohp_smt_sb),
      .tx_out_valid (tcm_tx_valid),
      .tx_out_data  (tcm_tx_data),
      .tx_out_sb    (tcm_tx_sb),
      .tx_bip       (ohp_smt_bip),
      .tx_tti_valid (tti_tx_valid),
      .tx_tti_mfas  (tti_tx_mfas),
      .tx_tti_bytes (tti_tx_bytes),
      .rx_in_valid  (ohp_smr_valid),
      .rx_in_data   (ohp_smr_data),
      .rx_in_sb     (ohp_smr_sb),
      .rx_out_valid (tcm_rx_valid),
      .rx_out_data  (tcm_rx_data),
      .rx_out_sb    (tcm_rx_sb),
      .rx_bip       (ohp_smr_bip),
      .rx_bip_ok    (ohp_smr_bip_ok),
      .rx_tti_valid (tcm_rx_tti_valid),
      .rx_tti_mfas  (tcm_rx_tti_mfas),
      .rx_tti_bytes (tcm_rx_tti_bytes),
      .tim          (st_tti_tim[KD_TTI_LAYER_TCM1+:KD_TCM_LEVELS]),
      .lof          (st_lof),
      .lom          (st_lom),
      .lane_align   (st_lane_align),
      .ais_req      (tcm_ais_req),
      .st_ltc       (st_tcm_ltc),
      .st_ais       (st_tcm_ais),
      .st_lck       (st_tcm_lck),
      .st_oci       (st_tcm_oci),
      .st_iae       (st_tcm_iae),
      .st_biae      (st_tcm_biae),
      .st_bdi       (st_tcm_bdi),
      .st_tsf       (st_tcm_tsf),
      .st_dm_running(st_dm_running),
      .st_dm_done   (st_dm_done),
      .st_dm_failed (st_dm_failed),
      .dm_result    (val_dm_result),
      .ev_dm_done   (ev_dm_done),
      .ev_dm_failed (ev_dm_failed),
      .ev_bip       (ev_tcm_bip),
      .ev_bei       (ev_tcm_bei),
      .gcc_tx_en    (gcc_tx_en),
      .gcc_tx_word  (gcc_tx_word),
      .gcc_tx_avail (gcc_tx_avail),
      .gcc_tx_pop   (gcc_tx_pop),
      .gcc_rx_en    (gcc_rx_en),
      .gcc_rx_valid (gcc_rx_valid),
      .gcc_rx_word  (gcc_rx_word),
      .gcc_rx_gap   (gcc_rx_gap)
  );

  // trail trace tables, fetched by the MFAS of each frame as it leaves the transmit grid
  kd_tti u_tti (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .cfg_tim_mode  (cfg_tim_mode),
      .fetch_valid   (frm_txg_valid),
      .fetch_sb      (frm_txg_sb),
      .tx_tti_valid  (tti_tx_valid),
      .tx_tti_mfas   (tti_tx_mfas),
      .tx_tti_bytes  (tti_tx_bytes),
      .rx_tti_valid  (tcm_rx_tti_valid),
      .rx_tti_mfas   (tcm_rx_tti_mfas),
      .rx_tti_bytes  (tcm_rx_tti_bytes),
      .win_wr        (win_wr),
      .win_rd        (win_rd),
      .win_validate  (win_validate),
      .win_invalidate(win_invalidate),
      .win_table     (win_table),
      .win_layer     (win_layer),
      .win_byte      (win_byte),
      .win_wdata     (win_wdata),
      .win_done      (win_done),
      .win_rdata     (win_rdata),
      .win_rvalid    (win_rvalid),
      .win_runcorr   (win_runcorr),
      .inj_ecc_single(inj_tti_ecc_single),
      .inj_ecc_double(inj_tti_ecc_double),
      .tim           (st_tti_tim),
      .st_tx_valid   (st_tti_tx_valid),
      .st_exp_valid  (st_tti_exp_valid),
      .st_rx_valid   (st_tti_rx_valid),
      .ev_ecc_corr   (ev_tti_ecc_corr),
      .ev_ecc_uncorr (ev_tti_ecc_uncorr)
  );

  // transmit: FEC
  kd_fenc u_fenc (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .inj_fec_sym(inj_fec_sym),
      .in_valid   (tcm_tx_valid),
      .in_data    (tcm_tx_data),
      .in_sb      (tcm_tx_sb),
      .out_valid  (fenc_valid),
      .out_data   (fenc_data),
      .out_sb     (fenc_sb)
  );

  // lanes, both directions, and the loopbacks
  kd_ltx u_ltx (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .cfg_prbs_en  (cfg_prbs_gen_en),
      .cfg_lpbk_ne  (cfg_lpbk_ne),
      .cfg_lpbk_fe  (cfg_lpbk_fe),
      .in_valid     (frm_scr_valid),
      .in_data      (frm_scr_data),
      .in_sb        (frm_scr_sb),
      .line_rx_valid(run_line_rx_valid),
      .line_rx_data (line_rx_data),
      .line_tx_valid(line_tx_valid),
      .line_tx_data (line_tx_data),
      .rx_valid     (ltx_rx_valid),
      .rx_data      (ltx_rx_data)
  );

  kd_lrx u_lrx (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .cfg_prbs_en   (cfg_prbs_chk_en),
      .inj_ecc_single(inj_lrx_ecc_single),
      .inj_ecc_double(inj_lrx_ecc_double),
      .in_valid      (ltx_rx_valid),
      .in_data       (ltx_rx_data),
      .out_valid     (lrx_valid),
      .out_data      (lrx_data),
      .out_sb        (lrx_sb),
      .lane_lock     (st_lane_lock),
      .lane_align    (st_lane_align),
      .ev_skew_err   (ev_skew_err),
      .ev_lane_slip  (ev_lane_slip),
      .ev_ecc_corr   (ev_lrx_ecc_corr),
      .ev_ecc_uncorr (ev_lrx_ecc_uncorr),
      .ev_prbs_err   (ev_prbs_err)
  );

  // receive: FEC
  kd_fdec u_fdec (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .cfg_corr_en   (cfg_fec_corr_en),
      .inj_ecc_single(inj_fdec_ecc_single),
      .inj_ecc_double(inj_fdec_ecc_double),
      .in_valid      (frm_rx_valid),
      .in_data       (frm_rx_data),
      .in_sb         (frm_rx_sb),
      .out_valid     (fdec_valid),
      .out_data      (fdec_data),
      .out_sb        (fdec_sb),
      .ev_corr_sym   (ev_fec_corr),
      .ev_uncorr_cw  (ev_fec_uncorr),
      .ev_ecc_corr   (ev_fdec_ecc_corr),
      .ev_ecc_uncorr (ev_fdec_ecc_uncorr)
  );

  // receive: decryption and verdict
  kd_sec_rx u_sec_rx (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .cfg_secure        (cfg_secure),
      .cfg_aid           (cfg_rx_aid),
      .cfg_ais_on_fail   (cfg_ais_on_fail),
      .cfg_mismatch_limit(cfg_mismatch_limit),
      .key_ld            (key_ld_rx),
      .key_ld_slot       (key_ld_slot),
      .key_ld_floor      (key_ld_ctr),
      .zeroize           (zeroize),
      .inj_ecc_single    (inj_srx_ecc_single),
      .inj_ecc_double    (inj_srx_ecc_double),
      .in_valid          (tcm_rx_valid),
      .in_data           (tcm_rx_data),
      .in_sb             (tcm_rx_sb),
      .out_valid         (sec_rx_valid),
      .out_data          (sec_rx_data),
      .out_sb            (sec_rx_sb),
      .ais_req           (sec_rx_ais_req),
      .slot_ready        (st_rx_slot_ready),
      .aes_blk_valid     (aes_rx_blk_valid),
      .aes_blk_ctr       (aes_rx_blk_ctr),
      .aes_blk_slot      (aes_rx_blk_slot),
      .aes_ks_valid      (aes_rx_ks_valid),
      .aes_ks            (aes_rx_ks),
      .ghs_in_valid      (ghs_rx_in_valid),
      .ghs_in_widx       (ghs_rx_in_widx),
      .ghs_in_data       (ghs_rx_in_data),
      .ghs_in_start      (ghs_rx_in_start),
      .ghs_in_end        (ghs_rx_in_end),
      .ghs_in_abort      (ghs_rx_in_abort),
      .ghs_in_slot       (ghs_rx_in_slot),
      .ghs_aad_valid     (ghs_rx_aad_valid),
      .ghs_aad_data      (ghs_rx_aad_data),
      .ghs_hash_valid    (ghs_rx_hash_valid),
      .ghs_hash          (ghs_rx_hash),
      .state             (st_rx_state),
      .slot_active       (st_rx_slot_active),
      .floor0            (val_rx_floor0),
      .floor1            (val_rx_floor1),
      .ev_pass           (ev_verd_pass),
      .ev_mismatch       (ev_verd_mismatch),
      .ev_replay         (ev_verd_replay),
      .ev_nokey          (ev_verd_nokey),
      .ev_lost           (ev_verd_lost),
      .ev_ecc_corr       (ev_srx_ecc_corr),
      .ev_ecc_uncorr     (ev_srx_ecc_uncorr)
  );

  kd_aes u_aes_rx (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld_rx),
      .key_ld_slot(key_ld_slot),
      .key_ld_key (key_ld_key),
      .busy       (aes_rx_busy),
      .slot_ready (aes_rx_slot_ready),
      .blk_valid  (aes_rx_blk_valid),
      .blk_ctr    (aes_rx_blk_ctr),
      .blk_slot   (aes_rx_blk_slot),
      .ks_valid   (aes_rx_ks_valid),
      .ks         (aes_rx_ks),
      .hkey_valid (aes_rx_hkey_valid),
      .hkey_slot  (aes_rx_hkey_slot),
      .hkey       (aes_rx_hkey)
  );

  kd_ghs u_ghs_rx (
      .clk       (clk),
      .rst_n     (dp_rst_n),
      .zeroize   (zeroize),
      .hkey_valid(aes_rx_hkey_valid),
      .hkey_slot (aes_rx_hkey_slot),
      .hkey      (aes_rx_hkey),
      .slot_ready(ghs_rx_slot_ready),
      .in_valid  (ghs_rx_in_valid),
      .in_widx   (ghs_rx_in_widx),
      .in_data   (ghs_rx_in_data),
      .in_start  (ghs_rx_in_start),
      .in_end    (ghs_rx_in_end),
      .in_abort  (ghs_rx_in_abort),
      .in_slot   (ghs_rx_in_slot),
      .aad_valid (ghs_rx_aad_valid),
      .aad_data  (ghs_rx_aad_data),
      .hash_valid(ghs_rx_hash_valid),
      .hash      (ghs_rx_hash)
  );

endmodule
