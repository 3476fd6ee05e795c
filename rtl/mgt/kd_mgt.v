// Management holds the APB4 register file in pclk, the counters in clk, and every crossing between
// the two. Configuration and commands cross under request and acknowledge handshakes, status through
// two-flop synchronizers and alarm events through the event synchronizer. Each side sees the other's
// reset through a synchronized indication and never takes a request from a side that is in reset.
module kd_mgt (
    clk,
    rst_n,
    pclk,
    presetn,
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
    irq,
    cfg_secure,
    cfg_ais_on_fail,
    cfg_fec_corr_en,
    cfg_prbs_gen_en,
    cfg_prbs_chk_en,
    cfg_lpbk_ne,
    cfg_lpbk_fe,
    cfg_tx_slot,
    cfg_tx_aid,
    cfg_rx_aid,
    cfg_lof_set,
    cfg_lof_clr,
    cfg_lom_set,
    cfg_lom_clr,
    cfg_mismatch_limit,
    dp_hold,
    key_ld_tx,
    key_ld_rx,
    key_ld_slot,
    key_ld_key,
    key_ld_ctr,
    zeroize,
    inj_sm_bip,
    inj_fec_sym,
    inj_tag,
    inj_lrx_ecc_single,
    inj_lrx_ecc_double,
    inj_fdec_ecc_single,
    inj_fdec_ecc_double,
    inj_stx_ecc_single,
    inj_stx_ecc_double,
    inj_srx_ecc_single,
    inj_srx_ecc_double,
    st_lane_lock,
    st_lane_align,
    st_oof,
    st_lof,
    st_oom,
    st_lom,
    st_ais,
    st_lck,
    st_oci,
    st_sm_bdi,
    st_pm_bdi,
    st_tx_slot_active,
    st_rx_slot_active,
    st_rx_state,
    st_tx_slot_ready,
    st_rx_slot_ready,
    st_tx_key_busy,
    st_rx_key_busy,
    st_tx_slot_in_use,
    val_tx_ctr0,
    val_tx_ctr1,
    val_rx_floor0,
    val_rx_floor1,
    ev_fec_corr,
    ev_fec_uncorr,
    ev_sm_bip,
    ev_sm_bei,
    ev_pm_bip,
    ev_pm_bei,
    ev_verd_pass,
    ev_verd_mismatch,
    ev_verd_replay,
    ev_verd_nokey,
    ev_verd_lost,
    ev_tx_smf,
    ev_tx_break,
    ev_sof_err,
    ev_mfas_err,
    ev_fas_err,
    ev_skew_err,
    ev_lane_slip,
    ev_lrx_ecc_corr,
    ev_lrx_ecc_uncorr,
    ev_fdec_ecc_corr,
    ev_fdec_ecc_uncorr,
    ev_stx_ecc_corr,
    ev_stx_ecc_uncorr,
    ev_srx_ecc_corr,
    ev_srx_ecc_uncorr,
    ev_prbs_err
);

  `include "kd_regs.vh"
  `include "kd_frame.vh"
  `include "kd_sec.vh"

  input wire clk;
  input wire rst_n;
  input wire pclk;
  input wire presetn;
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
  // configuration
  output wire cfg_secure;
  output wire cfg_ais_on_fail;
  output wire cfg_fec_corr_en;
  output wire cfg_prbs_gen_en;
  output wire cfg_prbs_chk_en;
  output wire cfg_lpbk_ne;
  output wire cfg_lpbk_fe;
  output wire cfg_tx_slot;
  output wire [KD_AID_W-1:0] cfg_tx_aid;
  output wire [KD_AID_W-1:0] cfg_rx_aid;
  output wire [15:0] cfg_lof_set;
  output wire [15:0] cfg_lof_clr;
  output wire [15:0] cfg_lom_set;
  output wire [15:0] cfg_lom_clr;
  output wire [3:0] cfg_mismatch_limit;
  output wire dp_hold;
  // key loads and commands
  output wire key_ld_tx;
  output wire key_ld_rx;
  output wire key_ld_slot;
  output wire [KD_KEY_W-1:0] key_ld_key;
  output wire [KD_CTR_W-1:0] key_ld_ctr;
  output wire zeroize;
  output wire inj_sm_bip;
  output wire inj_fec_sym;
  output wire inj_tag;
  output wire inj_lrx_ecc_single;
  output wire inj_lrx_ecc_double;
  output wire inj_fdec_ecc_single;
  output wire inj_fdec_ecc_double;
  output wire inj_stx_ecc_single;
  output wire inj_stx_ecc_double;
  output wire inj_srx_ecc_single;
  output wire inj_srx_ecc_double;
  // status
  input wire [KD_LANES-1:0] st_lane_lock;
  input wire st_lane_align;
  input wire st_oof;
  input wire st_lof;
  input wire st_oom;
  input wire st_lom;
  input wire st_ais;
  input wire st_lck;
  input wire st_oci;
  input wire st_sm_bdi;
  input wire st_pm_bdi;
  input wire st_tx_slot_active;
  input wire st_rx_slot_active;
  input wire [1:0] st_rx_state;
  input wire [1:0] st_tx_slot_ready;
  input wire [1:0] st_rx_slot_ready;
  input wire st_tx_key_busy;
  input wire st_rx_key_busy;
  input wire [KD_SLOTS-1:0] st_tx_slot_in_use;
  input wire [KD_CTR_W-1:0] val_tx_ctr0;
  input wire [KD_CTR_W-1:0] val_tx_ctr1;
  input wire [KD_CTR_W-1:0] val_rx_floor0;
  input wire [KD_CTR_W-1:0] val_rx_floor1;
  // events
  input wire [7:0] ev_fec_corr;
  input wire [3:0] ev_fec_uncorr;
  input wire [3:0] ev_sm_bip;
  input wire [3:0] ev_sm_bei;
  input wire [3:0] ev_pm_bip;
  input wire [3:0] ev_pm_bei;
  input wire ev_verd_pass;
  input wire ev_verd_mismatch;
  input wire ev_verd_replay;
  input wire ev_verd_nokey;
  input wire ev_verd_lost;
  input wire ev_tx_smf;
  input wire ev_tx_break;
  input wire ev_sof_err;
  input wire ev_mfas_err;
  input wire ev_fas_err;
  input wire ev_skew_err;
  input wire ev_lane_slip;
  input wire ev_lrx_ecc_corr;
  input wire ev_lrx_ecc_uncorr;
  input wire ev_fdec_ecc_corr;
  input wire ev_fdec_ecc_uncorr;
  input wire ev_stx_ecc_corr;
  input wire ev_stx_ecc_uncorr;
  input wire ev_srx_ecc_corr;
  input wire ev_srx_ecc_uncorr;
  input wire [KD_LANES*KD_PRBS_ERR_W-1:0] ev_prbs_err;

  // pprot carries nothing the block uses
  wire unused_pprot = ^pprot;

  // reset indications
  wire both_rst_n = rst_n && presetn;
  wire mgt_dp_ready;
  wire mgt_mg_up;

  kd_rst_sync u_dp_ready_sync (
      .clk        (pclk),
      .rst_n_async(both_rst_n),
      .rst_n_sync (mgt_dp_ready)
  );

  kd_rst_sync u_mg_up_sync (
      .clk        (clk),
      .rst_n_async(both_rst_n),
      .rst_n_sync (mgt_mg_up)
  );

  // status into pclk
  wire [KD_ST_DP_W-1:0] mgt_status_c = {
    st_rx_key_busy,
    st_tx_key_busy,
    st_rx_state,
    st_rx_slot_ready,
    st_tx_slot_ready,
    st_rx_slot_active,
    st_tx_slot_active,
    st_pm_bdi,
    st_sm_bdi,
    st_oci,
    st_lck,
    st_ais,
    st_lom,
    st_oom,
    st_lof,
    st_oof,
    st_lane_align
  };
  wire [KD_ST_DP_W-1:0] mgt_status_p;
  wire [KD_LANES-1:0] mgt_lane_lock_p;
  wire [KD_SLOTS-1:0] mgt_tx_in_use_p;

  kd_sync2 #(
      .WIDTH(KD_SLOTS + KD_LANES + KD_ST_DP_W)
  ) u_status_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .din  ({st_tx_slot_in_use, st_lane_lock, mgt_status_c}),
      .dout ({mgt_tx_in_use_p, mgt_lane_lock_p, mgt_status_p})
  );

  // alarm events into pclk
  wire [KD_AL_EVENTS-1:0] mgt_events_c = {
    ev_srx_ecc_uncorr,
    ev_srx_ecc_corr,
    ev_stx_ecc_uncorr,
    ev_stx_ecc_corr,
    ev_fdec_ecc_uncorr,
    ev_fdec_ecc_corr,
    ev_lrx_ecc_uncorr,
    ev_lrx_ecc_corr,
    ev_tx_break,
    ev_verd_lost,
    ev_verd_nokey,
    ev_verd_replay,
    ev_verd_mismatch,
    ev_mfas_err,
    ev_sof_err,
    ev_fas_err,
    ev_lane_slip,
    ev_skew_err
  };
  wire [KD_AL_EVENTS-1:0] mgt_events_p;

  genvar ev;
  generate
    for (ev = 0; ev < KD_AL_EVENTS; ev = ev + 1) begin : g_event_sync
      kd_sync_event u_sync (
          .src_clk  (clk),
          .src_rst_n(rst_n),
          .src_event(mgt_events_c[ev]),
          .dst_clk  (pclk),
          .dst_rst_n(presetn),
          .dst_event(mgt_events_p[ev])
      );
    end
  endgenerate

  // handshakes
  wire                 mgt_cfg_req_p;
  wire                 mgt_cfg_req_c;
  wire                 mgt_cfg_ack_c;
  wire                 mgt_cfg_ack_p;
  wire                 mgt_cfg_valid_c;
  wire                 mgt_cfg_valid_p;
  wire [KD_XFER_W-1:0] mgt_cfg_xfer;
  wire                 mgt_cmd_req_p;
  wire                 mgt_cmd_req_c;
  wire                 mgt_cmd_ack_c;
  wire                 mgt_cmd_ack_p;
  wire [  KD_OP_W-1:0] mgt_cmd_op;
  wire [ KD_INJ_W-1:0] mgt_cmd_inj;
  wire                 mgt_cmd_slot;
  wire [        255:0] mgt_cmd_key;
  wire [         63:0] mgt_cmd_ctr;
  wire [ KD_INJ_W-1:0] mgt_inj;
  wire                 mgt_snap;
  wire                 mgt_snap_clear;
  wire [          5:0] mgt_bank_sel;
  wire [ KD_CNT_W-1:0] mgt_bank_rdata;

  kd_sync2 #(
      .WIDTH(2)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({mgt_cmd_req_p, mgt_cfg_req_p}),
      .dout ({mgt_cmd_req_c, mgt_cfg_req_c})
  );

  // after a management reset the acknowledges read busy until the datapath shows them low
  kd_sync2 #(
      .WIDTH(3),
      .RESET_VALUE(3'b111)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .din  ({mgt_cfg_valid_c, mgt_cmd_ack_c, mgt_cfg_ack_c}),
      .dout ({mgt_cfg_valid_p, mgt_cmd_ack_p, mgt_cfg_ack_p})
  );

  kd_mgt_regs u_regs (
      .pclk        (pclk),
      .presetn     (presetn),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .dp_ready    (mgt_dp_ready),
      .dp_status   (mgt_status_p),
      .dp_lane_lock(mgt_lane_lock_p),
      .dp_tx_in_use(mgt_tx_in_use_p),
      .dp_events   (mgt_events_p),
      .bank_sel    (mgt_bank_sel),
      .bank_rdata  (mgt_bank_rdata),
      .cfg_req     (mgt_cfg_req_p),
      .cfg_ack     (mgt_cfg_ack_p),
      .cfg_valid   (mgt_cfg_valid_p),
      .cfg_xfer    (mgt_cfg_xfer),
      .cmd_req     (mgt_cmd_req_p),
      .cmd_ack     (mgt_cmd_ack_p),
      .cmd_op      (mgt_cmd_op),
      .cmd_inj     (mgt_cmd_inj),
      .cmd_slot    (mgt_cmd_slot),
      .cmd_key     (mgt_cmd_key),
      .cmd_ctr     (mgt_cmd_ctr)
  );

  kd_mgt_dp u_dp (
      .clk               (clk),
      .rst_n             (rst_n),
      .mg_up             (mgt_mg_up),
      .cfg_req           (mgt_cfg_req_c),
      .cfg_ack           (mgt_cfg_ack_c),
      .cfg_valid         (mgt_cfg_valid_c),
      .cfg_xfer          (mgt_cfg_xfer),
      .cmd_req           (mgt_cmd_req_c),
      .cmd_ack           (mgt_cmd_ack_c),
      .cmd_op            (mgt_cmd_op),
      .cmd_inj           (mgt_cmd_inj),
      .cmd_slot          (mgt_cmd_slot),
      .cmd_key           (mgt_cmd_key),
      .cmd_ctr           (mgt_cmd_ctr),
      .cfg_secure        (cfg_secure),
      .cfg_ais_on_fail   (cfg_ais_on_fail),
      .cfg_fec_corr_en   (cfg_fec_corr_en),
      .cfg_prbs_gen_en   (cfg_prbs_gen_en),
      .cfg_prbs_chk_en   (cfg_prbs_chk_en),
      .cfg_lpbk_ne       (cfg_lpbk_ne),
      .cfg_lpbk_fe       (cfg_lpbk_fe),
      .cfg_tx_slot       (cfg_tx_slot),
      .cfg_tx_aid        (cfg_tx_aid),
      .cfg_rx_aid        (cfg_rx_aid),
      .cfg_lof_set       (cfg_lof_set),
      .cfg_lof_clr       (cfg_lof_clr),
      .cfg_lom_set       (cfg_lom_set),
      .cfg_lom_clr       (cfg_lom_clr),
      .cfg_mismatch_limit(cfg_mismatch_limit),
      .snap              (mgt_snap),
      .snap_clear        (mgt_snap_clear),
      .key_ld_tx         (key_ld_tx),
      .key_ld_rx         (key_ld_rx),
      .key_ld_slot       (key_ld_slot),
      .key_ld_key        (key_ld_key),
      .key_ld_ctr        (key_ld_ctr),
      .zeroize           (zeroize),
      .inj               (mgt_inj)
  );

  // the datapath waits for its first configuration after a reset
  assign dp_hold             = !mgt_cfg_valid_c;

  assign inj_sm_bip          = mgt_inj[KD_INJ_SM_BIP];
  assign inj_fec_sym         = mgt_inj[KD_INJ_FEC_SYM];
  assign inj_tag             = mgt_inj[KD_INJ_TAG];
  assign inj_lrx_ecc_single  = mgt_inj[KD_INJ_LRX_ECC_SINGLE];
  assign inj_lrx_ecc_double  = mgt_inj[KD_INJ_LRX_ECC_DOUBLE];
  assign inj_fdec_ecc_single = mgt_inj[KD_INJ_FDEC_ECC_SINGLE];
  assign inj_fdec_ecc_double = mgt_inj[KD_INJ_FDEC_ECC_DOUBLE];
  assign inj_stx_ecc_single  = mgt_inj[KD_INJ_STX_ECC_SINGLE];
  assign inj_stx_ecc_double  = mgt_inj[KD_INJ_STX_ECC_DOUBLE];
  assign inj_srx_ecc_single  = mgt_inj[KD_INJ_SRX_ECC_SINGLE];
  assign inj_srx_ecc_double  = mgt_inj[KD_INJ_SRX_ECC_DOUBLE];

  kd_mgt_cnt u_cnt (
      .clk               (clk),
      .rst_n             (rst_n),
      .snap              (mgt_snap),
      .snap_clear        (mgt_snap_clear),
      .ev_fec_corr       (ev_fec_corr),
      .ev_fec_uncorr     (ev_fec_uncorr),
      .ev_sm_bip         (ev_sm_bip),
      .ev_sm_bei         (ev_sm_bei),
      .ev_pm_bip         (ev_pm_bip),
      .ev_pm_bei         (ev_pm_bei),
      .ev_verd_pass      (ev_verd_pass),
      .ev_verd_mismatch  (ev_verd_mismatch),
      .ev_verd_replay    (ev_verd_replay),
      .ev_verd_nokey     (ev_verd_nokey),
      .ev_verd_lost      (ev_verd_lost),
      .ev_tx_smf         (ev_tx_smf),
      .ev_tx_break       (ev_tx_break),
      .ev_sof_err        (ev_sof_err),
      .ev_mfas_err       (ev_mfas_err),
      .ev_fas_err        (ev_fas_err),
      .ev_skew_err       (ev_skew_err),
      .ev_lane_slip      (ev_lane_slip),
      .ev_lrx_ecc_corr   (ev_lrx_ecc_corr),
      .ev_lrx_ecc_uncorr (ev_lrx_ecc_uncorr),
      .ev_fdec_ecc_corr  (ev_fdec_ecc_corr),
      .ev_fdec_ecc_uncorr(ev_fdec_ecc_uncorr),
      .ev_stx_ecc_corr   (ev_stx_ecc_corr),
      .ev_stx_ecc_uncorr (ev_stx_ecc_uncorr),
      .ev_srx_ecc_corr   (ev_srx_ecc_corr),
      .ev_srx_ecc_uncorr (ev_srx_ecc_uncorr),
      .ev_prbs_err       (ev_prbs_err),
      .val_tx_ctr0       (val_tx_ctr0),
      .val_tx_ctr1       (val_tx_ctr1),
      .val_rx_floor0     (val_rx_floor0),
      .val_rx_floor1     (val_rx_floor1),
      .bank_sel          (mgt_bank_sel),
      .bank_rdata        (mgt_bank_rdata)
  );

endmodule
