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
  wire                    cfg_secure;
  wire                    cfg_ais_on_fail;
  wire                    cfg_fec_corr_en;
  wire                    cfg_prbs_gen_en;
  wire                    cfg_prbs_chk_en;
  wire                    cfg_lpbk_ne;
  wire                    cfg_lpbk_fe;
  wire                    cfg_tx_slot;
  wire [    KD_AID_W-1:0] cfg_tx_aid;
  wire [    KD_AID_W-1:0] cfg_rx_aid;
  wire [KD_PERSIST_W-1:0] cfg_lof_set;
  wire [KD_PERSIST_W-1:0] cfg_lof_clr;
  wire [KD_PERSIST_W-1:0] cfg_lom_set;
  wire [KD_PERSIST_W-1:0] cfg_lom_clr;
  wire [             3:0] cfg_mismatch_limit;
  wire                    dp_hold;
  wire                    key_ld_tx;
  wire                    key_ld_rx;
  wire                    key_ld_slot;
  wire [    KD_KEY_W-1:0] key_ld_key;
  wire [    KD_CTR_W-1:0] key_ld_ctr;
  wire                    zeroize;
  wire                    inj_sm_bip;
  wire                    inj_fec_sym;
  wire                    inj_tag;
  wire                    inj_lrx_ecc_single;
  wire                    inj_lrx_ecc_double;
  wire                    inj_fdec_ecc_single;
  wire                    inj_fdec_ecc_double;
  wire                    inj_stx_ecc_single;
  wire                    inj_stx_ecc_double;
  wire                    inj_srx_ecc_single;
  wire                    inj_srx_ecc_double;

  // transmit chain
  wire                    frm_txg_valid;
  wire [   KD_WORD_W-1:0] frm_txg_data;
  wire [     KD_SB_W-1:0] frm_txg_sb;
  wire                    sec_tx_valid;
  wire [   KD_WORD_W-1:0] sec_tx_data;
  wire [     KD_SB_W-1:0] sec_tx_sb;
  wire                    ohp_smt_valid;
  wire [   KD_WORD_W-1:0] ohp_smt_data;
  wire [     KD_SB_W-1:0] ohp_smt_sb;
  wire                    fenc_valid;
  wire [   KD_WORD_W-1:0] fenc_data;
  wire [     KD_SB_W-1:0] fenc_sb;
  wire                    frm_scr_valid;
  wire [   KD_WORD_W-1:0] frm_scr_data;
  wire [     KD_SB_W-1:0] frm_scr_sb;

  // receive chain
  wire                    ltx_rx_valid;
  wire [   KD_WORD_W-1:0] ltx_rx_data;
  wire                    lrx_valid;
  wire [   KD_WORD_W-1:0] lrx_data;
  wire [     KD_SB_W-1:0] lrx_sb;
  wire                    frm_rx_valid;
  wire [   KD_WORD_W-1:0] frm_rx_data;
  wire [     KD_SB_W-1:0] frm_rx_sb;
  wire                    fdec_valid;
  wire [   KD_WORD_W-1:0] fdec_data;
  wire [     KD_SB_W-1:0] fdec_sb;
  wire                    ohp_smr_valid;
  wire [   KD_WORD_W-1:0] ohp_smr_data;
  wire [     KD_SB_W-1:0] ohp_smr_sb;
  wire                    sec_rx_valid;
  wire [   KD_WORD_W-1:0] sec_rx_data;
  wire [     KD_SB_W-1:0] sec_rx_sb;
  wire                    sec_rx_ais_req;

  // transmit security engines
  wire [KD_AES_LANES-1:0] aes_tx_blk_valid;
  wire [        KS_W-1:0] aes_tx_blk_ctr;
  wire [KD_AES_LANES-1:0] aes_tx_blk_slot;
  wire [KD_AES_LANES-1:0] aes_tx_ks_valid;
  wire [        KS_W-1:0] aes_tx_ks;
  wire [    KD_SLOTS-1:0] aes_tx_slot_ready;
  wire                    aes_tx_busy;
  wire                    aes_tx_hkey_valid;
  wire                    aes_tx_hkey_slot;
  wire [    KD_BLK_W-1:0] aes_tx_hkey;
  wire [    KD_SLOTS-1:0] ghs_tx_slot_ready;
  wire                    ghs_tx_in_valid;
  wire [   KD_WIDX_W-1:0] ghs_tx_in_widx;
  wire [   KD_WORD_W-1:0] ghs_tx_in_data;
  wire                    ghs_tx_in_start;
  wire                    ghs_tx_in_end;
  wire                    ghs_tx_in_abort;
  wire                    ghs_tx_in_slot;
  wire                    ghs_tx_aad_valid;
  wire [    KD_BLK_W-1:0] ghs_tx_aad_data;
  wire                    ghs_tx_hash_valid;
  wire [    KD_BLK_W-1:0] ghs_tx_hash;

  // receive security engines
  wire [KD_AES_LANES-1:0] aes_rx_blk_valid;
  wire [        KS_W-1:0] aes_rx_blk_ctr;
  wire [KD_AES_LANES-1:0] aes_rx_blk_slot;
  wire [KD_AES_LANES-1:0] aes_rx_ks_valid;
  wire [        KS_W-1:0] aes_rx_ks;
  wire [    KD_SLOTS-1:0] aes_rx_slot_ready;
  wire                    aes_rx_busy;
  wire                    aes_rx_hkey_valid;
  wire                    aes_rx_hkey_slot;
  wire [    KD_BLK_W-1:0] aes_rx_hkey;
  wire [    KD_SLOTS-1:0] ghs_rx_slot_ready;
  wire                    ghs_rx_in_valid;
  wire [   KD_WIDX_W-1:0] ghs_rx_in_widx;
  wire [   KD_WORD_W-1:0] ghs_rx_in_data;
  wire                    ghs_rx_in_start;
  wire                    ghs_rx_in_end;
  wire                    ghs_rx_in_abort;
  wire                    ghs_rx_in_slot;
  wire                    ghs_rx_aad_valid;
  wire [    KD_BLK_W-1:0] ghs_rx_aad_data;
  wire                    ghs_rx_hash_valid;
  wire [    KD_BLK_W-1:0] ghs_rx_hash;

  // status levels
  wire [    KD_LANES-1:0] st_lane_lock;
  wire                    st_lane_align;
  wire                    st_oof;
  wire                    st_lof;
  wire                    st_oom;
  wire                    st_lom;
  wire                    st_ais;
  wire                    st_lck;
  wire                    st_oci;
  wire                    st_sm_bdi;
  wire                    st_pm_bdi;
  wire                    st_tx_slot_active;
  wire [    KD_SLOTS-1:0] st_tx_slot_in_use;
  wire                    st_rx_slot_active;
  wire [             1:0] st_rx_state;
  wire [    KD_SLOTS-1:0] st_tx_slot_ready;
  wire [    KD_SLOTS-1:0] st_rx_slot_ready;
  wire [    KD_CTR_W-1:0] val_tx_ctr0;
  wire [    KD_CTR_W-1:0] val_tx_ctr1;
  wire [    KD_CTR_W-1:0] val_rx_floor0;
  wire [    KD_CTR_W-1:0] val_rx_floor1;

  // events and counter increments
  wire [             7:0] ev_fec_corr;
  wire [             3:0] ev_fec_uncorr;
  wire [             3:0] ev_sm_bip;
  wire [             3:0] ev_sm_bei;
  wire [             3:0] ev_pm_bip;
  wire [             3:0] ev_pm_bei;
  wire                    ev_verd_pass;
  wire                    ev_verd_mismatch;
  wire                    ev_verd_replay;
  wire                    ev_verd_nokey;
  wire                    ev_verd_lost;
  wire                    ev_tx_smf;
  wire                    ev_tx_break;
  wire                    ev_sof_err;
  wire                    ev_mfas_err;
  wire                    ev_fas_err;
  wire                    ev_skew_err;
  wire                    ev_lane_slip;
  wire                    ev_lrx_ecc_corr;
  wire                    ev_lrx_ecc_uncorr;
  wire                    ev_fdec_ecc_corr;
  wire                    ev_fdec_ecc_uncorr;
  wire                    ev_stx_ecc_corr;
  wire                    ev_stx_ecc_uncorr;
  wire                    ev_srx_ecc_corr;
  wire                    ev_srx_ecc_uncorr;
  wire [  PRBS_ERR_W-1:0] ev_prbs_err;

  assign st_tx_slot_ready = aes_tx_slot_ready & ghs_tx_slot_ready;
  assign st_rx_slot_ready = aes_rx_slot_ready & ghs_rx_slot_ready;

  // management
  kd_mgt u_mgt (
      .clk                (clk),
      .rst_n              (dp_rst_n),
      .pclk               (pclk),
      .presetn            (mg_rst_n),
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
      .dp_hold            (dp_hold),
      .key_ld_tx          (key_ld_tx),
      .key_ld_rx          (key_ld_rx),
      .key_ld_slot        (key_ld_slot),
      .key_ld_key         (key_ld_key),
      .key_ld_ctr         (key_ld_ctr),
      .zeroize            (zeroize),
      .inj_sm_bip         (inj_sm_bip),
      .inj_fec_sym        (inj_fec_sym),
      .inj_tag            (inj_tag),
      .inj_lrx_ecc_single (inj_lrx_ecc_single),
      .inj_lrx_ecc_double (inj_lrx_ecc_double),
      .inj_fdec_ecc_single(inj_fdec_ecc_single),
      .inj_fdec_ecc_double(inj_fdec_ecc_double),
      .inj_stx_ecc_single (inj_stx_ecc_single),
      .inj_stx_ecc_double (inj_stx_ecc_double),
      .inj_srx_ecc_single (inj_srx_ecc_single),
      .inj_srx_ecc_double (inj_srx_ecc_double),
      .st_lane_lock       (st_lane_lock),
      .st_lane_align      (st_lane_align),
      .st_oof             (st_oof),
      .st_lof             (st_lof),
      .st_oom             (st_oom),
      .st_lom             (st_lom),
      .st_ais             (st_ais),
      .st_lck             (st_lck),
      .st_oci             (st_oci),
      .st_sm_bdi          (st_sm_bdi),
      .st_pm_bdi          (st_pm_bdi),
      .st_tx_slot_active  (st_tx_slot_active),
      .st_rx_slot_active  (st_rx_slot_active),
      .st_rx_state        (st_rx_state),
      .st_tx_slot_ready   (st_tx_slot_ready),
      .st_rx_slot_ready   (st_rx_slot_ready),
      .st_tx_key_busy     (aes_tx_busy),
      .st_rx_key_busy     (aes_rx_busy),
      .st_tx_slot_in_use  (st_tx_slot_in_use),
      .val_tx_ctr0        (val_tx_ctr0),
      .val_tx_ctr1        (val_tx_ctr1),
      .val_rx_floor0      (val_rx_floor0),
      .val_rx_floor1      (val_rx_floor1),
      .ev_fec_corr        (ev_fec_corr),
      .ev_fec_uncorr      (ev_fec_uncorr),
      .ev_sm_bip          (ev_sm_bip),
      .ev_sm_bei          (ev_sm_bei),
      .ev_pm_bip          (ev_pm_bip),
      .ev_pm_bei          (ev_pm_bei),
      .ev_verd_pass       (ev_verd_pass),
      .ev_verd_mismatch   (ev_verd_mismatch),
      .ev_verd_replay     (ev_verd_replay),
      .ev_verd_nokey      (ev_verd_nokey),
      .ev_verd_lost       (ev_verd_lost),
      .ev_tx_smf          (ev_tx_smf),
      .ev_tx_break        (ev_tx_break),
      .ev_sof_err         (ev_sof_err),
      .ev_mfas_err        (ev_mfas_err),
      .ev_fas_err         (ev_fas_err),
      .ev_skew_err        (ev_skew_err),
      .ev_lane_slip       (ev_lane_slip),
      .ev_lrx_ecc_corr    (ev_lrx_ecc_corr),
      .ev_lrx_ecc_uncorr  (ev_lrx_ecc_uncorr),
      .ev_fdec_ecc_corr   (ev_fdec_ecc_corr),
      .ev_fdec_ecc_uncorr (ev_fdec_ecc_uncorr),
      .ev_stx_ecc_corr    (ev_stx_ecc_corr),
      .ev_stx_ecc_uncorr  (ev_stx_ecc_uncorr),
      .ev_srx_ecc_corr    (ev_srx_ecc_corr),
      .ev_srx_ecc_uncorr  (ev_srx_ecc_uncorr),
      .ev_prbs_err        (ev_prbs_err)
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
      .smr_in_valid (fdec_valid),
      .smr_in_data  (fdec_data),
      .smr_in_sb    (fdec_sb),
      .smr_out_valid(ohp_smr_valid),
      .smr_out_data (ohp_smr_data),
      .smr_out_sb   (ohp_smr_sb),
      .pmr_in_valid (sec_rx_valid),
      .pmr_in_data  (sec_rx_data),
      .pmr_in_sb    (sec_rx_sb),
      .pmr_ais_req  (sec_rx_ais_req),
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
      .ev_pm_bei    (ev_pm_bei)
  );

  // transmit: FEC
  kd_fenc u_fenc (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .inj_fec_sym(inj_fec_sym),
      .in_valid   (ohp_smt_valid),
      .in_data    (ohp_smt_data),
      .in_sb      (ohp_smt_sb),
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
      .in_valid          (ohp_smr_valid),
      .in_data           (ohp_smr_data),
      .in_sb             (ohp_smr_sb),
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
