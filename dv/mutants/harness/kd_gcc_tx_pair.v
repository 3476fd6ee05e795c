// Channel transmit crossing with the transmit TCM stage that reads its buffer, wired as in kd_otne
module kd_gcc_tx_pair (
    clk,
    rst_n,
    pclk,
    presetn,
    dp_ready,
    mg_up,
    kex_tx_en,
    kex_rx_en,
    kex_tx_word,
    kex_tx_valid,
    kex_tx_take,
    kex_line_ready,
    kex_tx_underrun,
    kex_rx_valid,
    kex_rx_word,
    kex_rx_gap,
    gcc_rx_en,
    gcc_rx_valid,
    gcc_rx_word,
    gcc_rx_gap,
    cfg_tx_mode,
    cfg_dm_mode,
    inj_tcm_bip,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    tx_bip,
    tti_valid,
    tti_mfas,
    tti_bytes,
    bei_back,
    bdi_back,
    dm_loop,
    dm_send,
    dm_mode,
    dm_word
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_tcm.vh"

  input wire clk;
  input wire rst_n;
  input wire pclk;
  input wire presetn;
  input wire dp_ready;
  input wire mg_up;
  input wire kex_tx_en;
  input wire kex_rx_en;
  input wire [KD_GCC_W-1:0] kex_tx_word;
  input wire kex_tx_valid;
  output wire kex_tx_take;
  output wire kex_line_ready;
  output wire kex_tx_underrun;
  output wire kex_rx_valid;
  output wire [KD_GCC_W-1:0] kex_rx_word;
  output wire kex_rx_gap;
  output wire gcc_rx_en;
  input wire gcc_rx_valid;
  input wire [KD_GCC_W-1:0] gcc_rx_word;
  input wire gcc_rx_gap;
  input wire [KD_TCM_LEVELS-1:0] cfg_tx_mode;
  input wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_dm_mode;
  input wire [KD_TCM_LEVELS-1:0] inj_tcm_bip;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output wire out_valid;
  output wire [KD_WORD_W-1:0] out_data;
  output wire [KD_SB_W-1:0] out_sb;
  input wire [7:0] tx_bip;
  input wire tti_valid;
  input wire [7:0] tti_mfas;
  input wire [KD_TTI_TX_LAYERS*8-1:0] tti_bytes;
  input wire [KD_TCM_LEVELS*KD_TCM_BEI_W-1:0] bei_back;
  input wire [KD_TCM_LEVELS-1:0] bdi_back;
  input wire [KD_TCM_LEVELS-1:0] dm_loop;
  input wire [KD_TCM_LEVELS-1:0] dm_send;
  output wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] dm_mode;
  output wire dm_word;

  wire gcc_tx_en;
  wire [KD_GCC_W-1:0] gcc_tx_word;
  wire gcc_tx_avail;
  wire gcc_tx_pop;

  kd_mgt_kex u_cross (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .dp_ready       (dp_ready),
      .mg_up          (mg_up),
      .kex_tx_en      (kex_tx_en),
      .kex_rx_en      (kex_rx_en),
      .kex_tx_word    (kex_tx_word),
      .kex_tx_valid   (kex_tx_valid),
      .kex_tx_take    (kex_tx_take),
      .kex_line_ready (kex_line_ready),
      .kex_tx_underrun(kex_tx_underrun),
      .kex_rx_valid   (kex_rx_valid),
      .kex_rx_word    (kex_rx_word),
      .kex_rx_gap     (kex_rx_gap),
      .gcc_tx_en      (gcc_tx_en),
      .gcc_tx_word    (gcc_tx_word),
      .gcc_tx_avail   (gcc_tx_avail),
      .gcc_tx_pop     (gcc_tx_pop),
      .gcc_rx_en      (gcc_rx_en),
      .gcc_rx_valid   (gcc_rx_valid),
      .gcc_rx_word    (gcc_rx_word),
      .gcc_rx_gap     (gcc_rx_gap)
  );

  kd_tcm_tx u_tcm_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tx_mode (cfg_tx_mode),
      .cfg_dm_mode (cfg_dm_mode),
      .inj_tcm_bip (inj_tcm_bip),
      .in_valid    (in_valid),
      .in_data     (in_data),
      .in_sb       (in_sb),
      .out_valid   (out_valid),
      .out_data    (out_data),
      .out_sb      (out_sb),
      .tx_bip      (tx_bip),
      .tti_valid   (tti_valid),
      .tti_mfas    (tti_mfas),
      .tti_bytes   (tti_bytes),
      .bei_back    (bei_back),
      .bdi_back    (bdi_back),
      .dm_loop     (dm_loop),
      .dm_send     (dm_send),
      .dm_mode     (dm_mode),
      .dm_word     (dm_word),
      .gcc_tx_en   (gcc_tx_en),
      .gcc_tx_word (gcc_tx_word),
      .gcc_tx_avail(gcc_tx_avail),
      .gcc_tx_pop  (gcc_tx_pop)
  );

endmodule
