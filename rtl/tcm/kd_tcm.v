// Tandem connection monitoring for the six TCM levels of the ODU. The transmit stage sits after
// the SM overhead and writes the fields of the sourced levels, the DMti bits and the trail trace
// bytes. The receive stage sits after the SM check, qualifies each frame, checks the monitored and
// sunk levels, zeros the sunk fields toward the client, and runs the delay measurements.
module kd_tcm (
    clk,
    rst_n,
    cfg_tx_mode,
    cfg_rx_mode,
    cfg_dm_mode,
    cfg_ais_en,
    cfg_bdi_en,
    cfg_tim_act,
    dm_start,
    dm_level,
    inj_tcm_bip,
    tx_in_valid,
    tx_in_data,
    tx_in_sb,
    tx_out_valid,
    tx_out_data,
    tx_out_sb,
    tx_bip,
    tx_tti_valid,
    tx_tti_mfas,
    tx_tti_bytes,
    rx_in_valid,
    rx_in_data,
    rx_in_sb,
    rx_out_valid,
    rx_out_data,
    rx_out_sb,
    rx_bip,
    rx_bip_ok,
    rx_tti_valid,
    rx_tti_mfas,
    rx_tti_bytes,
    tim,
    lof,
    lom,
    lane_align,
    ais_req,
    st_ltc,
    st_ais,
    st_lck,
    st_oci,
    st_iae,
    st_biae,
    st_bdi,
    st_tsf,
    st_dm_running,
    st_dm_done,
    st_dm_failed,
    dm_result,
    ev_dm_done,
    ev_dm_failed,
    ev_bip,
    ev_bei
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_tcm.vh"

  input wire clk;
  input wire rst_n;
  // configuration, per level
  input wire [KD_TCM_LEVELS-1:0] cfg_tx_mode;
  input wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_rx_mode;
  input wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_dm_mode;
  input wire [KD_TCM_LEVELS-1:0] cfg_ais_en;
  input wire [KD_TCM_LEVELS-1:0] cfg_bdi_en;
  input wire [KD_TCM_LEVELS-1:0] cfg_tim_act;
  // commands and error insertion
  input wire dm_start;
  input wire [KD_TCM_LEVEL_W-1:0] dm_level;
  input wire [KD_TCM_LEVELS-1:0] inj_tcm_bip;
  // transmit stage
  input wire tx_in_valid;
  input wire [KD_WORD_W-1:0] tx_in_data;
  input wire [KD_SB_W-1:0] tx_in_sb;
  output wire tx_out_valid;
  output wire [KD_WORD_W-1:0] tx_out_data;
  output wire [KD_SB_W-1:0] tx_out_sb;
  input wire [7:0] tx_bip;
  input wire tx_tti_valid;
  input wire [7:0] tx_tti_mfas;
  input wire [KD_TTI_TX_LAYERS*8-1:0] tx_tti_bytes;
  // receive stage
  input wire rx_in_valid;
  input wire [KD_WORD_W-1:0] rx_in_data;
  input wire [KD_SB_W-1:0] rx_in_sb;
  output wire rx_out_valid;
  output wire [KD_WORD_W-1:0] rx_out_data;
  output wire [KD_SB_W-1:0] rx_out_sb;
  input wire [7:0] rx_bip;
  input wire rx_bip_ok;
  output wire rx_tti_valid;
  output wire [7:0] rx_tti_mfas;
  output wire [KD_TTI_RX_LAYERS*8-1:0] rx_tti_bytes;
  input wire [KD_TCM_LEVELS-1:0] tim;
  // defects and consequent actions
  input wire lof;
  input wire lom;
  input wire lane_align;
  output wire ais_req;
  // status and events, per level
  output wire [KD_TCM_LEVELS-1:0] st_ltc;
  output wire [KD_TCM_LEVELS-1:0] st_ais;
  output wire [KD_TCM_LEVELS-1:0] st_lck;
  output wire [KD_TCM_LEVELS-1:0] st_oci;
  output wire [KD_TCM_LEVELS-1:0] st_iae;
  output wire [KD_TCM_LEVELS-1:0] st_biae;
  output wire [KD_TCM_LEVELS-1:0] st_bdi;
  output wire [KD_TCM_LEVELS-1:0] st_tsf;
  output wire [KD_TCM_LEVELS-1:0] st_dm_running;
  output wire [KD_TCM_LEVELS-1:0] st_dm_done;
  output wire [KD_TCM_LEVELS-1:0] st_dm_failed;
  output wire [KD_TCM_LEVELS*KD_TCM_DM_W-1:0] dm_result;
  output wire [KD_TCM_LEVELS-1:0] ev_dm_done;
  output wire [KD_TCM_LEVELS-1:0] ev_dm_failed;
  output wire [KD_TCM_LEVELS*KD_TCM_BEI_W-1:0] ev_bip;
  output wire [KD_TCM_LEVELS*KD_TCM_BEI_W-1:0] ev_bei;

  // pass-through shell with the stage delays
  reg                 tx_valid_s1;
  reg                 tx_valid_s2;
  reg [KD_WORD_W-1:0] tx_data_s1;
  reg [KD_WORD_W-1:0] tx_data_s2;
  reg [  KD_SB_W-1:0] tx_sb_s1;
  reg [  KD_SB_W-1:0] tx_sb_s2;
  reg                 rx_valid_s1;
  reg                 rx_valid_s2;
  reg [KD_WORD_W-1:0] rx_data_s1;
  reg [KD_WORD_W-1:0] rx_data_s2;
  reg [  KD_SB_W-1:0] rx_sb_s1;
  reg [  KD_SB_W-1:0] rx_sb_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_s1 <= 1'b0;
      tx_valid_s2 <= 1'b0;
      rx_valid_s1 <= 1'b0;
      rx_valid_s2 <= 1'b0;
    end else begin
      tx_valid_s1 <= tx_in_valid;
      tx_valid_s2 <= tx_valid_s1;
      rx_valid_s1 <= rx_in_valid;
      rx_valid_s2 <= rx_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (tx_in_valid) begin
      tx_data_s1 <= tx_in_data;
      tx_sb_s1   <= tx_in_sb;
    end
    if (tx_valid_s1) begin
      tx_data_s2 <= tx_data_s1;
      tx_sb_s2   <= tx_sb_s1;
    end
    if (rx_in_valid) begin
      rx_data_s1 <= rx_in_data;
      rx_sb_s1   <= rx_in_sb;
    end
    if (rx_valid_s1) begin
      rx_data_s2 <= rx_data_s1;
      rx_sb_s2   <= rx_sb_s1;
    end
  end

  assign tx_out_valid  = tx_valid_s2;
  assign tx_out_data   = tx_data_s2;
  assign tx_out_sb     = tx_sb_s2;
  assign rx_out_valid  = rx_valid_s2;
  assign rx_out_data   = rx_data_s2;
  assign rx_out_sb     = rx_sb_s2;

  assign rx_tti_valid  = 1'b0;
  assign rx_tti_mfas   = 8'd0;
  assign rx_tti_bytes  = {KD_TTI_RX_LAYERS * 8{1'b0}};
  assign ais_req       = 1'b0;
  assign st_ltc        = {KD_TCM_LEVELS{1'b0}};
  assign st_ais        = {KD_TCM_LEVELS{1'b0}};
  assign st_lck        = {KD_TCM_LEVELS{1'b0}};
  assign st_oci        = {KD_TCM_LEVELS{1'b0}};
  assign st_iae        = {KD_TCM_LEVELS{1'b0}};
  assign st_biae       = {KD_TCM_LEVELS{1'b0}};
  assign st_bdi        = {KD_TCM_LEVELS{1'b0}};
  assign st_tsf        = {KD_TCM_LEVELS{1'b0}};
  assign st_dm_running = {KD_TCM_LEVELS{1'b0}};
  assign st_dm_done    = {KD_TCM_LEVELS{1'b0}};
  assign st_dm_failed  = {KD_TCM_LEVELS{1'b0}};
  assign dm_result     = {KD_TCM_LEVELS * KD_TCM_DM_W{1'b0}};
  assign ev_dm_done    = {KD_TCM_LEVELS{1'b0}};
  assign ev_dm_failed  = {KD_TCM_LEVELS{1'b0}};
  assign ev_bip        = {KD_TCM_LEVELS * KD_TCM_BEI_W{1'b0}};
  assign ev_bei        = {KD_TCM_LEVELS * KD_TCM_BEI_W{1'b0}};

  wire unused_inputs = &{
    1'b0,
    cfg_tx_mode,
    cfg_rx_mode,
    cfg_dm_mode,
    cfg_ais_en,
    cfg_bdi_en,
    cfg_tim_act,
    dm_start,
    dm_level,
    inj_tcm_bip,
    tx_bip,
    tx_tti_valid,
    tx_tti_mfas,
    tx_tti_bytes,
    rx_bip,
    rx_bip_ok,
    tim,
    lof,
    lom,
    lane_align
  };

endmodule
