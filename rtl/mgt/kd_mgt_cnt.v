// Event counters and the snapshot bank, in clk. Every counter saturates at 32 bits. A snapshot
// copies all counters and the four 64-bit values into the bank on one edge, and a snapshot with
// clear restarts each counter from that cycle's increment, so no event is lost across a clear.
// pclk reads the bank straight from its flops, so they have no reset and change only while pclk
// refuses bank reads: after a datapath reset we clear them once DP_READY is seen low in clk.
module kd_mgt_cnt (
    clk,
    rst_n,
    snap,
    snap_clear,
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
    ev_tti_ecc_corr,
    ev_tti_ecc_uncorr,
    val_tx_ctr0,
    val_tx_ctr1,
    val_rx_floor0,
    val_rx_floor1,
    dp_ready_c,
    bank_ready,
    bank_sel,
    bank_rdata
);

  `include "kd_regs.vh"
  `include "kd_frame.vh"
  `include "kd_sec.vh"

  input wire clk;
  input wire rst_n;
  input wire snap;
  input wire snap_clear;
  // increments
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
  input wire ev_tti_ecc_corr;
  input wire ev_tti_ecc_uncorr;
  input wire [KD_CTR_W-1:0] val_tx_ctr0;
  input wire [KD_CTR_W-1:0] val_tx_ctr1;
  input wire [KD_CTR_W-1:0] val_rx_floor0;
  input wire [KD_CTR_W-1:0] val_rx_floor1;
  // DP_READY seen in clk, and our answer that the bank is cleared
  input wire dp_ready_c;
  output wire bank_ready;
  // bank read port, driven from pclk while the bank is still
  input wire [6:0] bank_sel;
  output reg [KD_CNT_W-1:0] bank_rdata;

  localparam INC_W = 8;
  localparam PRBS_LANES = KD_LANES;
  localparam TCM_FIRST = KD_CNT_NUM + PRBS_LANES;
  localparam COUNTERS = TCM_FIRST + KD_TCNT_NUM;
  localparam BANK_ROWS = COUNTERS + 2 * KD_VAL_NUM;

  // increments, registered first to keep the input paths short
  wire [INC_W*COUNTERS-1:0] inc_in;
  reg  [INC_W*COUNTERS-1:0] inc_q;

  assign inc_in[INC_W*KD_CNT_FEC_CORR+:INC_W] = ev_fec_corr;
  assign inc_in[INC_W*KD_CNT_FEC_UNCORR+:INC_W] = {4'd0, ev_fec_uncorr};
  assign inc_in[INC_W*KD_CNT_SM_BIP+:INC_W] = {4'd0, ev_sm_bip};
  assign inc_in[INC_W*KD_CNT_SM_BEI+:INC_W] = {4'd0, ev_sm_bei};
  assign inc_in[INC_W*KD_CNT_PM_BIP+:INC_W] = {4'd0, ev_pm_bip};
  assign inc_in[INC_W*KD_CNT_PM_BEI+:INC_W] = {4'd0, ev_pm_bei};
  assign inc_in[INC_W*KD_CNT_VERD_PASS+:INC_W] = {7'd0, ev_verd_pass};
  assign inc_in[INC_W*KD_CNT_VERD_MISMATCH+:INC_W] = {7'd0, ev_verd_mismatch};
  assign inc_in[INC_W*KD_CNT_VERD_REPLAY+:INC_W] = {7'd0, ev_verd_replay};
  assign inc_in[INC_W*KD_CNT_VERD_NOKEY+:INC_W] = {7'd0, ev_verd_nokey};
  assign inc_in[INC_W*KD_CNT_VERD_LOST+:INC_W] = {7'd0, ev_verd_lost};
  assign inc_in[INC_W*KD_CNT_TX_SMF+:INC_W] = {7'd0, ev_tx_smf};
  assign inc_in[INC_W*KD_CNT_TX_BREAK+:INC_W] = {7'd0, ev_tx_break};
  assign inc_in[INC_W*KD_CNT_SOF_ERR+:INC_W] = {7'd0, ev_sof_err};
  assign inc_in[INC_W*KD_CNT_MFAS_ERR+:INC_W] = {7'd0, ev_mfas_err};
  assign inc_in[INC_W*KD_CNT_FAS_ERR+:INC_W] = {7'd0, ev_fas_err};
  assign inc_in[INC_W*KD_CNT_SKEW_ERR+:INC_W] = {7'd0, ev_skew_err};
  assign inc_in[INC_W*KD_CNT_LANE_SLIP+:INC_W] = {7'd0, ev_lane_slip};
  assign inc_in[INC_W*KD_CNT_LRX_ECC_CORR+:INC_W] = {7'd0, ev_lrx_ecc_corr};
  assign inc_in[INC_W*KD_CNT_LRX_ECC_UNCORR+:INC_W] = {7'd0, ev_lrx_ecc_uncorr};
  assign inc_in[INC_W*KD_CNT_FDEC_ECC_CORR+:INC_W] = {7'd0, ev_fdec_ecc_corr};
  assign inc_in[INC_W*KD_CNT_FDEC_ECC_UNCORR+:INC_W] = {7'd0, ev_fdec_ecc_uncorr};
  assign inc_in[INC_W*KD_CNT_STX_ECC_CORR+:INC_W] = {7'd0, ev_stx_ecc_corr};
  assign inc_in[INC_W*KD_CNT_STX_ECC_UNCORR+:INC_W] = {7'd0, ev_stx_ecc_uncorr};
  assign inc_in[INC_W*KD_CNT_SRX_ECC_CORR+:INC_W] = {7'd0, ev_srx_ecc_corr};
  assign inc_in[INC_W*KD_CNT_SRX_ECC_UNCORR+:INC_W] = {7'd0, ev_srx_ecc_uncorr};

  genvar lane;
  generate
    for (lane = 0; lane < PRBS_LANES; lane = lane + 1) begin : g_prbs_inc
      assign inc_in[INC_W*(KD_CNT_NUM+lane)+:INC_W] = {
        {(INC_W - KD_PRBS_ERR_W) {1'b0}}, ev_prbs_err[KD_PRBS_ERR_W*lane+:KD_PRBS_ERR_W]
      };
    end
  endgenerate

  genvar level;
  generate
    for (level = 0; level < KD_MGT_LEVELS; level = level + 1) begin : g_tcm_inc
      assign inc_in[INC_W*(TCM_FIRST+2*level+KD_TCNT_BIP)+:INC_W] = {4'd0, ev_tcm_bip[4*level+:4]};
      assign inc_in[INC_W*(TCM_FIRST+2*level+KD_TCNT_BEI)+:INC_W] = {4'd0, ev_tcm_bei[4*level+:4]};
    end
  endgenerate

  assign inc_in[INC_W*(TCM_FIRST+KD_TCNT_TTI_ECC_CORR)+:INC_W]   = {7'd0, ev_tti_ecc_corr};
  assign inc_in[INC_W*(TCM_FIRST+KD_TCNT_TTI_ECC_UNCORR)+:INC_W] = {7'd0, ev_tti_ecc_uncorr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= {INC_W * COUNTERS{1'b0}};
    end else begin
      inc_q <= inc_in;
    end
  end

  // Clear after a datapath reset. The wipe is a flop, because a gate of two flops that rst_n clears
  // at slightly different times could pulse and reach the bank on a clk edge as the reset asserts.
  reg bank_ready_q;
  reg wipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ready_q <= 1'b0;
      wipe_q       <= 1'b0;
    end else begin
      wipe_q <= !bank_ready_q && !dp_ready_c && !wipe_q;
      if (wipe_q) begin
        bank_ready_q <= 1'b1;
      end
    end
  end

  assign bank_ready = bank_ready_q;

  // counters and their bank copies
  wire                          take = snap || snap_clear;
  wire [KD_CNT_W*BANK_ROWS-1:0] bank_flat;

  genvar idx;
  generate
    for (idx = 0; idx < COUNTERS; idx = idx + 1) begin : g_cnt
      reg [KD_CNT_W-1:0] count_q;
      reg [KD_CNT_W-1:0] bank_q;
      wire [INC_W-1:0] inc = inc_q[INC_W*idx+:INC_W];
      wire [KD_CNT_W:0] sum = {1'b0, count_q} + {{(KD_CNT_W + 1 - INC_W) {1'b0}}, inc};
      wire [KD_CNT_W-1:0] sum_sat = sum[KD_CNT_W] ? {KD_CNT_W{1'b1}} : sum[KD_CNT_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {KD_CNT_W{1'b0}};
        end else begin
          count_q <= snap_clear ? {{(KD_CNT_W - INC_W) {1'b0}}, inc} : sum_sat;
        end
      end

      always @(posedge clk) begin
        if (wipe_q) begin
          bank_q <= {KD_CNT_W{1'b0}};
        end else if (take) begin
          bank_q <= count_q;
        end
      end

      assign bank_flat[KD_CNT_W*idx+:KD_CNT_W] = bank_q;
    end
  endgenerate

  // 64-bit values, low word first
  reg [64*KD_VAL_NUM-1:0] val_bank_q;

  always @(posedge clk) begin
    if (wipe_q) begin
      val_bank_q <= {64 * KD_VAL_NUM{1'b0}};
    end else if (take) begin
      val_bank_q <= {val_rx_floor1, val_rx_floor0, val_tx_ctr1, val_tx_ctr0};
    end
  end

  assign bank_flat[KD_CNT_W*COUNTERS+:64*KD_VAL_NUM] = val_bank_q;

  // read port
  integer row;
  always @* begin
    bank_rdata = {KD_CNT_W{1'b0}};
    for (row = 0; row < BANK_ROWS; row = row + 1) begin
      if (bank_sel == row[6:0]) begin
        bank_rdata = bank_flat[KD_CNT_W*row+:KD_CNT_W];
      end
    end
  end

endmodule
