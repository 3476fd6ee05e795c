// Management holds the APB4 register file in pclk, the counters in clk, and every crossing between
// the two. Configuration and commands cross under request and acknowledge handshakes, status through
// two-flop synchronizers and alarm events through the event synchronizer. Each side sees the other's
// reset through a synchronized indication and never takes a request from a side that is in reset.
// The key-exchange channel's register window and commands pass to kd_kex in pclk, and its line words
// cross in kd_mgt_kex.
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
    cfg_tcm_tx_mode,
    cfg_tcm_rx_mode,
    cfg_tcm_dm_mode,
    cfg_tcm_ais_en,
    cfg_tcm_bdi_en,
    cfg_tcm_tim_act,
    cfg_sm_tim_act,
    cfg_pm_tim_act,
    cfg_tim_mode,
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
    inj_tti_ecc_single,
    inj_tti_ecc_double,
    inj_tcm_bip,
    dm_start,
    dm_level,
    win_wr,
    win_rd,
    win_validate,
    win_invalidate,
    win_table,
    win_layer,
    win_byte,
    win_wdata,
    win_done,
    win_rdata,
    win_rvalid,
    win_runcorr,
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
    st_tcm_ltc,
    st_tcm_ais,
    st_tcm_lck,
    st_tcm_oci,
    st_tcm_iae,
    st_tcm_biae,
    st_tcm_bdi,
    st_tcm_tsf,
    st_dm_running,
    st_dm_done,
    st_dm_failed,
    val_dm_result,
    st_tti_tim,
    st_tti_tx_valid,
    st_tti_exp_valid,
    st_tti_rx_valid,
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
    ev_prbs_err,
    ev_tcm_bip,
    ev_tcm_bei,
    ev_dm_done,
    ev_dm_failed,
    ev_tti_ecc_corr,
    ev_tti_ecc_uncorr,
    kex_reg_req,
    kex_reg_write,
    kex_reg_addr,
    kex_reg_wdata,
    kex_reg_strb,
    kex_reg_rdata,
    kex_reg_err,
    kex_key_ld_tx,
    kex_key_ld_rx,
    kex_key_ld_key,
    kex_key_ld_seq,
    kex_key_ld_refuse,
    kex_zeroize,
    kex_snap,
    kex_snap_clear,
    kex_inj_tag,
    kex_inj_tx_single,
    kex_inj_tx_double,
    kex_inj_rx_single,
    kex_inj_rx_double,
    kex_irq,
    kex_tx_en,
    kex_rx_en,
    kex_line_tx_word,
    kex_line_tx_valid,
    kex_line_tx_take,
    kex_line_ready,
    kex_line_tx_underrun,
    kex_line_rx_valid,
    kex_line_rx_word,
    kex_line_rx_gap,
    gcc_tx_en,
    gcc_tx_word,
    gcc_tx_avail,
    gcc_tx_pop,
    gcc_rx_en,
    gcc_rx_valid,
    gcc_rx_word,
    gcc_rx_gap
);

  `include "kd_regs.vh"
  `include "kd_frame.vh"
  `include "kd_sec.vh"
  `include "kd_kex.vh"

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
  output wire [KD_MGT_LEVELS-1:0] cfg_tcm_tx_mode;
  output wire [2*KD_MGT_LEVELS-1:0] cfg_tcm_rx_mode;
  output wire [2*KD_MGT_LEVELS-1:0] cfg_tcm_dm_mode;
  output wire [KD_MGT_LEVELS-1:0] cfg_tcm_ais_en;
  output wire [KD_MGT_LEVELS-1:0] cfg_tcm_bdi_en;
  output wire [KD_MGT_LEVELS-1:0] cfg_tcm_tim_act;
  output wire cfg_sm_tim_act;
  output wire cfg_pm_tim_act;
  output wire [2*KD_MGT_LAYERS-1:0] cfg_tim_mode;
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
  output wire inj_tti_ecc_single;
  output wire inj_tti_ecc_double;
  output wire [KD_MGT_LEVELS-1:0] inj_tcm_bip;
  // delay measurement start and the trail trace window
  output wire dm_start;
  output wire [2:0] dm_level;
  output wire win_wr;
  output wire win_rd;
  output wire win_validate;
  output wire win_invalidate;
  output wire [1:0] win_table;
  output wire [2:0] win_layer;
  output wire [5:0] win_byte;
  output wire [7:0] win_wdata;
  input wire win_done;
  input wire [7:0] win_rdata;
  input wire win_rvalid;
  input wire win_runcorr;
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
  input wire [KD_MGT_LEVELS-1:0] st_tcm_ltc;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_ais;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_lck;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_oci;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_iae;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_biae;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_bdi;
  input wire [KD_MGT_LEVELS-1:0] st_tcm_tsf;
  input wire [KD_MGT_LEVELS-1:0] st_dm_running;
  input wire [KD_MGT_LEVELS-1:0] st_dm_done;
  input wire [KD_MGT_LEVELS-1:0] st_dm_failed;
  input wire [KD_MGT_LEVELS*KD_DM_RESULT_W-1:0] val_dm_result;
  input wire [KD_MGT_LAYERS-1:0] st_tti_tim;
  input wire [KD_MGT_TX_LAYERS-1:0] st_tti_tx_valid;
  input wire [KD_MGT_LAYERS-1:0] st_tti_exp_valid;
  input wire [KD_MGT_LAYERS-1:0] st_tti_rx_valid;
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
  input wire [4*KD_MGT_LEVELS-1:0] ev_tcm_bip;
  input wire [4*KD_MGT_LEVELS-1:0] ev_tcm_bei;
  input wire [KD_MGT_LEVELS-1:0] ev_dm_done;
  input wire [KD_MGT_LEVELS-1:0] ev_dm_failed;
  input wire ev_tti_ecc_corr;
  input wire ev_tti_ecc_uncorr;
  // key-exchange channel, pclk
  output wire kex_reg_req;
  output wire kex_reg_write;
  output wire [KD_KEX_ADDR_W-1:0] kex_reg_addr;
  output wire [31:0] kex_reg_wdata;
  output wire [3:0] kex_reg_strb;
  input wire [31:0] kex_reg_rdata;
  input wire kex_reg_err;
  output wire kex_key_ld_tx;
  output wire kex_key_ld_rx;
  output wire [KD_KEY_W-1:0] kex_key_ld_key;
  output wire [KD_CTR_W-1:0] kex_key_ld_seq;
  input wire kex_key_ld_refuse;
  output wire kex_zeroize;
  output wire kex_snap;
  output wire kex_snap_clear;
  output wire kex_inj_tag;
  output wire kex_inj_tx_single;
  output wire kex_inj_tx_double;
  output wire kex_inj_rx_single;
  output wire kex_inj_rx_double;
  input wire kex_irq;
  input wire kex_tx_en;
  input wire kex_rx_en;
  input wire [KD_GCC_W-1:0] kex_line_tx_word;
  input wire kex_line_tx_valid;
  output wire kex_line_tx_take;
  output wire kex_line_ready;
  output wire kex_line_tx_underrun;
  output wire kex_line_rx_valid;
  output wire [KD_GCC_W-1:0] kex_line_rx_word;
  output wire kex_line_rx_gap;
  // key-exchange channel words, clk
  output wire gcc_tx_en;
  output wire [KD_GCC_W-1:0] gcc_tx_word;
  output wire gcc_tx_avail;
  input wire gcc_tx_pop;
  output wire gcc_rx_en;
  input wire gcc_rx_valid;
  input wire [KD_GCC_W-1:0] gcc_rx_word;
  input wire gcc_rx_gap;

  // pprot carries nothing the block uses
  wire unused_pprot = ^pprot;

  // Reset indications. Each side reads the other's reset only through a synchronizer in its own
  // clock and reset, so the indication never changes between its own edges and its takes stay whole.
  // DP_READY follows the bank's ready flag, which rst_n clears and which sets once the bank has been
  // cleared. The clk copy of DP_READY resets to 1, so the bank waits to see pclk refuse its reads.
  wire mgt_dp_ready;
  wire mgt_dp_ready_c;
  wire mgt_bank_ready;
  wire mgt_mg_up;

  kd_sync2 u_dp_ready_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .din  (mgt_bank_ready),
      .dout (mgt_dp_ready)
  );

  kd_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_dp_ready_back_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (mgt_dp_ready),
      .dout (mgt_dp_ready_c)
  );

  kd_sync2 u_mg_up_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (presetn),
      .dout (mgt_mg_up)
  );

  // status into pclk
  // Flags cross bit by bit, where a bit caught an edge late only delays that flag. RX_STATE is a
  // code, and a Sync to Loss change caught on two edges read 3 for a cycle, so it takes the bus
  // synchronizer. A value the machine never held would need both bits to change twice within two
  // pclk cycles, and after Loss the machine reaches Sync only on the verdict of a whole SMF.
  localparam ST_FLAGS_W = KD_ST_DP_W - 2;

  wire [ST_FLAGS_W-1:0] mgt_flags_c = {
    st_rx_key_busy,
    st_tx_key_busy,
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
  wire [ST_FLAGS_W-1:0] mgt_flags_p;
  wire [1:0] mgt_rx_state_p;
  wire [KD_LANES-1:0] mgt_lane_lock_p;
  wire [KD_SLOTS-1:0] mgt_tx_in_use_p;

  kd_sync2 #(
      .WIDTH(KD_SLOTS + KD_LANES + ST_FLAGS_W)
  ) u_status_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .din  ({st_tx_slot_in_use, st_lane_lock, mgt_flags_c}),
      .dout ({mgt_tx_in_use_p, mgt_lane_lock_p, mgt_flags_p})
  );

  kd_sync_bus #(
      .WIDTH(2)
  ) u_rx_state_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .din  (st_rx_state),
      .dout (mgt_rx_state_p)
  );

  wire [KD_ST_DP_W-1:0] mgt_status_p = {
    mgt_flags_p[ST_FLAGS_W-1:KD_ST_RX_STATE], mgt_rx_state_p, mgt_flags_p[KD_ST_RX_STATE-1:0]
  };

  // tandem connection and trail trace status into pclk
  localparam TCM_ST_ALL = KD_MGT_LEVELS * KD_TCM_ST_W;
  localparam TCM_FLAGS_ALL = KD_MGT_LEVELS * KD_TAL_DEFECTS;
  localparam DM_ST_W = KD_TCM_ST_W - KD_TAL_DEFECTS;
  localparam DM_W = DM_ST_W + KD_DM_RESULT_W;
  localparam DM_RESULT_ALL = KD_MGT_LEVELS * KD_DM_RESULT_W;
  localparam TTI_ST_W = KD_TTI_ST_TIM + KD_MGT_LAYERS;
  localparam TCM_EVENTS = 2 * KD_MGT_LEVELS + 2;

  wire [TCM_FLAGS_ALL-1:0] mgt_tcm_flags_c;
  wire [TCM_FLAGS_ALL-1:0] mgt_tcm_flags_p;
  wire [TCM_ST_ALL-1:0] mgt_tcm_status_p;
  wire [DM_RESULT_ALL-1:0] mgt_dm_result_p;
  wire [TTI_ST_W-1:0] mgt_tti_status_c = {
    st_tti_tim,
    st_tti_rx_valid,
    st_tti_exp_valid,
    st_tti_tx_valid[KD_MGT_TX_LAYERS-1:1],
    1'b0,
    st_tti_tx_valid[0]
  };
  wire [TTI_ST_W-1:0] mgt_tti_status_p;

  kd_sync2 #(
      .WIDTH(TCM_FLAGS_ALL + TTI_ST_W)
  ) u_tcm_status_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .din  ({mgt_tti_status_c, mgt_tcm_flags_c}),
      .dout ({mgt_tti_status_p, mgt_tcm_flags_p})
  );

  // The defects are flags. The measurement bits are a code (never two set) and the result changes
  // with them, so a level's measurement state takes one bus synchronizer. Only a start ends DM_DONE
  // or DM_FAILED, a command round trip apart, so a read never shows two bits set or a mix of two
  // results. A measurement that fails within two pclk cycles of its start can read with no bit set
  // for a cycle, as if it had never run.
  genvar lvl;
  generate
    for (lvl = 0; lvl < KD_MGT_LEVELS; lvl = lvl + 1) begin : g_tcm_status
      // a level with a transparent receive side shows no defects, whatever the tables find
      wire [1:0] rx_mode = cfg_tcm_rx_mode[2*lvl+:2];
      wire rx_checked = (rx_mode == 2'd1) || (rx_mode == 2'd2);
      wire [KD_TAL_DEFECTS-1:0] defects = {
        st_tcm_tsf[lvl],
        st_tti_tim[lvl+2],
        st_tcm_bdi[lvl],
        st_tcm_biae[lvl],
        st_tcm_iae[lvl],
        st_tcm_oci[lvl],
        st_tcm_lck[lvl],
        st_tcm_ais[lvl],
        st_tcm_ltc[lvl]
      };
      assign mgt_tcm_flags_c[KD_TAL_DEFECTS*lvl+:KD_TAL_DEFECTS] =
          defects & {KD_TAL_DEFECTS{rx_checked}};

      wire [DM_W-1:0] dm_c = {
        st_dm_failed[lvl],
        st_dm_done[lvl],
        st_dm_running[lvl],
        val_dm_result[KD_DM_RESULT_W*lvl+:KD_DM_RESULT_W]
      };
      wire [DM_W-1:0] dm_p;
      wire dm_done_p = dm_p[KD_DM_RESULT_W+KD_TCM_ST_DM_DONE-KD_TAL_DEFECTS];

      kd_sync_bus #(
          .WIDTH(DM_W)
      ) u_dm_sync (
          .clk  (pclk),
          .rst_n(presetn),
          .din  (dm_c),
          .dout (dm_p)
      );

      assign mgt_tcm_status_p[KD_TCM_ST_W*lvl+:KD_TCM_ST_W] = {
        dm_p[DM_W-1:KD_DM_RESULT_W], mgt_tcm_flags_p[KD_TAL_DEFECTS*lvl+:KD_TAL_DEFECTS]
      };
      assign mgt_dm_result_p[KD_DM_RESULT_W*lvl+:KD_DM_RESULT_W] =
          dm_p[KD_DM_RESULT_W-1:0] & {KD_DM_RESULT_W{dm_done_p}};
    end
  endgenerate

  wire [TCM_EVENTS-1:0] mgt_tcm_events_c = {
    ev_tti_ecc_uncorr, ev_tti_ecc_corr, ev_dm_failed, ev_dm_done
  };
  wire [TCM_EVENTS-1:0] mgt_tcm_events_p;

  genvar tev;
  generate
    for (tev = 0; tev < TCM_EVENTS; tev = tev + 1) begin : g_tcm_event_sync
      kd_sync_event u_sync (
          .src_clk  (clk),
          .src_rst_n(rst_n),
          .src_event(mgt_tcm_events_c[tev]),
          .dst_clk  (pclk),
          .dst_rst_n(presetn),
          .dst_event(mgt_tcm_events_p[tev])
      );
    end
  endgenerate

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
  wire                         mgt_cfg_req_p;
  wire                         mgt_cfg_held;
  wire                         mgt_cmd_held;
  wire                         mgt_cfg_req_c;
  wire                         mgt_cfg_ack_c;
  wire                         mgt_cfg_ack_p;
  wire                         mgt_cfg_valid_c;
  wire                         mgt_cfg_valid_p;
  wire [        KD_XFER_W-1:0] mgt_cfg_xfer;
  wire                         mgt_cmd_req_p;
  wire                         mgt_cmd_req_c;
  wire                         mgt_cmd_ack_c;
  wire                         mgt_cmd_ack_p;
  wire [          KD_OP_W-1:0] mgt_cmd_op;
  wire [         KD_INJ_W-1:0] mgt_cmd_inj;
  wire                         mgt_cmd_slot;
  wire [                255:0] mgt_cmd_key;
  wire [                 63:0] mgt_cmd_ctr;
  wire [         KD_INJ_W-1:0] mgt_inj;
  wire                         mgt_snap;
  wire                         mgt_snap_clear;
  wire [                  6:0] mgt_bank_sel;
  wire [         KD_ARG_W-1:0] mgt_cmd_arg;
  wire [KD_TTI_RDATA_UNCORR:0] mgt_cmd_rdata;
  wire [         KD_CNT_W-1:0] mgt_bank_rdata;
  wire                         mgt_irq;
  wire [     KD_INJ_KEX_W-1:0] mgt_kex_inj;

  // The requests that cross are the held flags of the handed words, in the datapath's reset
  // domain, so our own request bits only serve the register file and the checkers here.
  wire                         unused_req_p = mgt_cmd_req_p ^ mgt_cfg_req_p;

  kd_sync2 #(
      .WIDTH(2)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .din  ({mgt_cmd_held, mgt_cfg_held}),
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
      .pclk             (pclk),
      .presetn          (presetn),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (mgt_irq),
      .dp_ready         (mgt_dp_ready),
      .dp_status        (mgt_status_p),
      .dp_lane_lock     (mgt_lane_lock_p),
      .dp_tx_in_use     (mgt_tx_in_use_p),
      .dp_events        (mgt_events_p),
      .dp_tcm_status    (mgt_tcm_status_p),
      .dp_tti_status    (mgt_tti_status_p),
      .dp_dm_result     (mgt_dm_result_p),
      .dp_tcm_events    (mgt_tcm_events_p),
      .bank_sel         (mgt_bank_sel),
      .bank_rdata       (mgt_bank_rdata),
      .cfg_req          (mgt_cfg_req_p),
      .cfg_held         (mgt_cfg_held),
      .cfg_ack          (mgt_cfg_ack_p),
      .cfg_ack_c        (mgt_cfg_ack_c),
      .cfg_valid        (mgt_cfg_valid_p),
      .cfg_xfer         (mgt_cfg_xfer),
      .cmd_req          (mgt_cmd_req_p),
      .cmd_held         (mgt_cmd_held),
      .cmd_ack          (mgt_cmd_ack_p),
      .cmd_ack_c        (mgt_cmd_ack_c),
      .cmd_op           (mgt_cmd_op),
      .cmd_inj          (mgt_cmd_inj),
      .cmd_slot         (mgt_cmd_slot),
      .cmd_key          (mgt_cmd_key),
      .cmd_ctr          (mgt_cmd_ctr),
      .cmd_arg          (mgt_cmd_arg),
      .cmd_rdata        (mgt_cmd_rdata),
      .kex_reg_req      (kex_reg_req),
      .kex_reg_rdata    (kex_reg_rdata),
      .kex_reg_err      (kex_reg_err),
      .kex_key_ld_tx    (kex_key_ld_tx),
      .kex_key_ld_rx    (kex_key_ld_rx),
      .kex_key_ld_key   (kex_key_ld_key),
      .kex_key_ld_seq   (kex_key_ld_seq),
      .kex_key_ld_refuse(kex_key_ld_refuse),
      .kex_zeroize      (kex_zeroize),
      .kex_snap         (kex_snap),
      .kex_snap_clear   (kex_snap_clear),
      .kex_inj          (mgt_kex_inj)
  );

  // key-exchange channel
  assign irq               = mgt_irq || kex_irq;
  assign kex_reg_write     = pwrite;
  assign kex_reg_addr      = paddr[KD_KEX_ADDR_W-1:0];
  assign kex_reg_wdata     = pwdata;
  assign kex_reg_strb      = pstrb;
  assign kex_inj_tag       = mgt_kex_inj[KD_INJ_KEX_TAG-KD_INJ_KEX_TAG];
  assign kex_inj_tx_single = mgt_kex_inj[KD_INJ_KEX_TX_ECC_SINGLE-KD_INJ_KEX_TAG];
  assign kex_inj_tx_double = mgt_kex_inj[KD_INJ_KEX_TX_ECC_DOUBLE-KD_INJ_KEX_TAG];
  assign kex_inj_rx_single = mgt_kex_inj[KD_INJ_KEX_RX_ECC_SINGLE-KD_INJ_KEX_TAG];
  assign kex_inj_rx_double = mgt_kex_inj[KD_INJ_KEX_RX_ECC_DOUBLE-KD_INJ_KEX_TAG];

  kd_mgt_kex u_kex (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .dp_ready       (mgt_dp_ready),
      .mg_up          (mgt_mg_up),
      .kex_tx_en      (kex_tx_en),
      .kex_rx_en      (kex_rx_en),
      .kex_tx_word    (kex_line_tx_word),
      .kex_tx_valid   (kex_line_tx_valid),
      .kex_tx_take    (kex_line_tx_take),
      .kex_line_ready (kex_line_ready),
      .kex_tx_underrun(kex_line_tx_underrun),
      .kex_rx_valid   (kex_line_rx_valid),
      .kex_rx_word    (kex_line_rx_word),
      .kex_rx_gap     (kex_line_rx_gap),
      .gcc_tx_en      (gcc_tx_en),
      .gcc_tx_word    (gcc_tx_word),
      .gcc_tx_avail   (gcc_tx_avail),
      .gcc_tx_pop     (gcc_tx_pop),
      .gcc_rx_en      (gcc_rx_en),
      .gcc_rx_valid   (gcc_rx_valid),
      .gcc_rx_word    (gcc_rx_word),
      .gcc_rx_gap     (gcc_rx_gap)
  );

  kd_mgt_dp u_dp (
      .clk               (clk),
      .rst_n             (rst_n),
      .presetn           (presetn),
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
      .cmd_arg           (mgt_cmd_arg),
      .cmd_rdata         (mgt_cmd_rdata),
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
      .cfg_tcm_tx_mode   (cfg_tcm_tx_mode),
      .cfg_tcm_rx_mode   (cfg_tcm_rx_mode),
      .cfg_tcm_dm_mode   (cfg_tcm_dm_mode),
      .cfg_tcm_ais_en    (cfg_tcm_ais_en),
      .cfg_tcm_bdi_en    (cfg_tcm_bdi_en),
      .cfg_tcm_tim_act   (cfg_tcm_tim_act),
      .cfg_sm_tim_act    (cfg_sm_tim_act),
      .cfg_pm_tim_act    (cfg_pm_tim_act),
      .cfg_tim_mode      (cfg_tim_mode),
      .snap              (mgt_snap),
      .snap_clear        (mgt_snap_clear),
      .key_ld_tx         (key_ld_tx),
      .key_ld_rx         (key_ld_rx),
      .key_ld_slot       (key_ld_slot),
      .key_ld_key        (key_ld_key),
      .key_ld_ctr        (key_ld_ctr),
      .zeroize           (zeroize),
      .inj               (mgt_inj),
      .dm_start          (dm_start),
      .dm_level          (dm_level),
      .win_wr            (win_wr),
      .win_rd            (win_rd),
      .win_validate      (win_validate),
      .win_invalidate    (win_invalidate),
      .win_table         (win_table),
      .win_layer         (win_layer),
      .win_byte          (win_byte),
      .win_wdata         (win_wdata),
      .win_done          (win_done),
      .win_rdata         (win_rdata),
      .win_rvalid        (win_rvalid),
      .win_runcorr       (win_runcorr)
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
  assign inj_tti_ecc_single  = mgt_inj[KD_INJ_TTI_ECC_SINGLE];
  assign inj_tti_ecc_double  = mgt_inj[KD_INJ_TTI_ECC_DOUBLE];
  assign inj_tcm_bip         = mgt_inj[KD_INJ_TCM_BIP+:KD_MGT_LEVELS];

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
      .ev_tcm_bip        (ev_tcm_bip),
      .ev_tcm_bei        (ev_tcm_bei),
      .ev_tti_ecc_corr   (ev_tti_ecc_corr),
      .ev_tti_ecc_uncorr (ev_tti_ecc_uncorr),
      .val_tx_ctr0       (val_tx_ctr0),
      .val_tx_ctr1       (val_tx_ctr1),
      .val_rx_floor0     (val_rx_floor0),
      .val_rx_floor1     (val_rx_floor1),
      .dp_ready_c        (mgt_dp_ready_c),
      .bank_ready        (mgt_bank_ready),
      .bank_sel          (mgt_bank_sel),
      .bank_rdata        (mgt_bank_rdata)
  );

endmodule
