// Trail trace tables for the eight receive and seven transmit layers. Port
// list only for now, every output held at zero.
module kd_tti (
    clk,
    rst_n,
    cfg_tim_mode,
    fetch_valid,
    fetch_sb,
    tx_tti_valid,
    tx_tti_mfas,
    tx_tti_bytes,
    rx_tti_valid,
    rx_tti_mfas,
    rx_tti_bytes,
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
    inj_ecc_single,
    inj_ecc_double,
    tim,
    st_tx_valid,
    st_exp_valid,
    st_rx_valid,
    ev_ecc_corr,
    ev_ecc_uncorr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_word.vh"
  `include "kd_tti.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [KD_TTI_RX_LAYERS*KD_TTI_TIM_MODE_W-1:0] cfg_tim_mode;
  // snoop of the transmit grid output, word 0 of each frame
  input wire fetch_valid;
  input wire [KD_SB_W-1:0] fetch_sb;
  // transmit bytes of one frame, SM in the top byte
  output wire tx_tti_valid;
  output wire [7:0] tx_tti_mfas;
  output wire [KD_TTI_TX_LAYERS*8-1:0] tx_tti_bytes;
  // received bytes of one qualified frame, SM in the top byte
  input wire rx_tti_valid;
  input wire [7:0] rx_tti_mfas;
  input wire [KD_TTI_RX_LAYERS*8-1:0] rx_tti_bytes;
  // window
  input wire win_wr;
  input wire win_rd;
  input wire win_validate;
  input wire win_invalidate;
  input wire [KD_TTI_TABLE_W-1:0] win_table;
  input wire [KD_TTI_LAYER_W-1:0] win_layer;
  input wire [KD_TTI_BYTE_W-1:0] win_byte;
  input wire [7:0] win_wdata;
  output wire win_done;
  output wire [7:0] win_rdata;
  output wire win_rvalid;
  output wire win_runcorr;
  // error injection
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  // status and events
  output wire [KD_TTI_RX_LAYERS-1:0] tim;
  output wire [KD_TTI_TX_LAYERS-1:0] st_tx_valid;
  output wire [KD_TTI_RX_LAYERS-1:0] st_exp_valid;
  output wire [KD_TTI_RX_LAYERS-1:0] st_rx_valid;
  output wire ev_ecc_corr;
  output wire ev_ecc_uncorr;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{
    clk,
    rst_n,
    cfg_tim_mode,
    fetch_valid,
    fetch_sb,
    rx_tti_valid,
    rx_tti_mfas,
    rx_tti_bytes,
    win_wr,
    win_rd,
    win_validate,
    win_invalidate,
    win_table,
    win_layer,
    win_byte,
    win_wdata,
    inj_ecc_single,
    inj_ecc_double
  };
  /* verilator lint_on UNUSEDSIGNAL */

  assign tx_tti_valid  = 1'b0;
  assign tx_tti_mfas   = 8'h00;
  assign tx_tti_bytes  = {(KD_TTI_TX_LAYERS * 8) {1'b0}};
  assign win_done      = 1'b0;
  assign win_rdata     = 8'h00;
  assign win_rvalid    = 1'b0;
  assign win_runcorr   = 1'b0;
  assign tim           = {KD_TTI_RX_LAYERS{1'b0}};
  assign st_tx_valid   = {KD_TTI_TX_LAYERS{1'b0}};
  assign st_exp_valid  = {KD_TTI_RX_LAYERS{1'b0}};
  assign st_rx_valid   = {KD_TTI_RX_LAYERS{1'b0}};
  assign ev_ecc_corr   = 1'b0;
  assign ev_ecc_uncorr = 1'b0;

endmodule
