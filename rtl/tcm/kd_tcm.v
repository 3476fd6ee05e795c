// Tandem connection monitoring for the six TCM levels of the ODU. The transmit stage sits after
// the SM overhead and writes the fields of the sourced levels, the DMti bits and the trail trace
// bytes. The receive stage sits after the SM check, qualifies each frame, checks the monitored and
// sunk levels, zeros the sunk fields toward the client, and runs the delay measurements. Both stages
// also carry the key-exchange channel bytes in word 306.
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
    ev_bei,
    gcc_tx_en,
    gcc_tx_word,
    gcc_tx_avail,
    gcc_tx_pop,
    gcc_rx_en,
    gcc_rx_valid,
    gcc_rx_word,
    gcc_rx_gap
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
  // key-exchange channel words
  input wire gcc_tx_en;
  input wire [KD_GCC_W-1:0] gcc_tx_word;
  input wire gcc_tx_avail;
  output wire gcc_tx_pop;
  input wire gcc_rx_en;
  output wire gcc_rx_valid;
  output wire [KD_GCC_W-1:0] gcc_rx_word;
  output wire gcc_rx_gap;

  localparam FIELD_W = 8 * KD_TCM_FIELD_BYTES;

  // transmit stage
  wire [KD_TCM_LEVELS*KD_TCM_BEI_W-1:0] tcm_bei_back;
  wire [KD_TCM_LEVELS-1:0] tcm_bdi_back;
  wire [KD_TCM_LEVELS-1:0] tcm_dm_loop;
  wire [KD_TCM_LEVELS-1:0] tcm_dm_send;
  wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] tcm_dm_mode;
  wire tcm_tx_dm_word;

  kd_tcm_tx u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_tx_mode (cfg_tx_mode),
      .cfg_dm_mode (cfg_dm_mode),
      .inj_tcm_bip (inj_tcm_bip),
      .in_valid    (tx_in_valid),
      .in_data     (tx_in_data),
      .in_sb       (tx_in_sb),
      .out_valid   (tx_out_valid),
      .out_data    (tx_out_data),
      .out_sb      (tx_out_sb),
      .tx_bip      (tx_bip),
      .tti_valid   (tx_tti_valid),
      .tti_mfas    (tx_tti_mfas),
      .tti_bytes   (tx_tti_bytes),
      .bei_back    (tcm_bei_back),
      .bdi_back    (tcm_bdi_back),
      .dm_loop     (tcm_dm_loop),
      .dm_send     (tcm_dm_send),
      .dm_mode     (tcm_dm_mode),
      .dm_word     (tcm_tx_dm_word),
      .gcc_tx_en   (gcc_tx_en),
      .gcc_tx_word (gcc_tx_word),
      .gcc_tx_avail(gcc_tx_avail),
      .gcc_tx_pop  (gcc_tx_pop)
  );

  // receive stage
  wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] tcm_rx_mode;
  wire [KD_TCM_LEVELS-1:0] tcm_ais_en;
  wire [KD_TCM_LEVELS-1:0] tcm_bdi_en;
  wire [KD_TCM_LEVELS-1:0] tcm_tim_act;
  wire tcm_rx_dm_word;
  wire tcm_rec_early_valid;
  wire tcm_rec_early_qualified;
  wire tcm_rec_valid;
  wire tcm_rec_qualified;
  wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] tcm_rec_mode;
  wire [KD_TCM_LEVELS*FIELD_W-1:0] tcm_rec_fields;
  wire [7:0] tcm_rec_dm;
  wire [7:0] tcm_rec_bip;
  wire tcm_rec_bip_ok;
  wire [7:0] tcm_rec_mfas;
  wire [7:0] tcm_rec_sm_tti;
  wire [7:0] tcm_rec_pm_tti;

  kd_tcm_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_rx_mode        (cfg_rx_mode),
      .cfg_ais_en         (cfg_ais_en),
      .cfg_bdi_en         (cfg_bdi_en),
      .cfg_tim_act        (cfg_tim_act),
      .in_valid           (rx_in_valid),
      .in_data            (rx_in_data),
      .in_sb              (rx_in_sb),
      .out_valid          (rx_out_valid),
      .out_data           (rx_out_data),
      .out_sb             (rx_out_sb),
      .rx_bip             (rx_bip),
      .rx_bip_ok          (rx_bip_ok),
      .rx_mode            (tcm_rx_mode),
      .ais_en             (tcm_ais_en),
      .bdi_en             (tcm_bdi_en),
      .tim_act            (tcm_tim_act),
      .dm_word            (tcm_rx_dm_word),
      .rec_early_valid    (tcm_rec_early_valid),
      .rec_early_qualified(tcm_rec_early_qualified),
      .rec_valid          (tcm_rec_valid),
      .rec_qualified      (tcm_rec_qualified),
      .rec_mode           (tcm_rec_mode),
      .rec_fields         (tcm_rec_fields),
      .rec_dm             (tcm_rec_dm),
      .rec_bip            (tcm_rec_bip),
      .rec_bip_ok         (tcm_rec_bip_ok),
      .rec_mfas           (tcm_rec_mfas),
      .rec_sm_tti         (tcm_rec_sm_tti),
      .rec_pm_tti         (tcm_rec_pm_tti),
      .gcc_rx_en          (gcc_rx_en),
      .gcc_rx_valid       (gcc_rx_valid),
      .gcc_rx_word        (gcc_rx_word),
      .gcc_rx_gap         (gcc_rx_gap)
  );

  // trail trace bytes of each qualified frame
  reg                              tti_valid_q;
  reg     [                   7:0] tti_mfas_q;
  reg     [KD_TTI_RX_LAYERS*8-1:0] tti_bytes_q;
  reg     [   KD_TCM_LEVELS*8-1:0] tcm_rec_tti;
  integer                          level_idx;

  always @* begin
    for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
      tcm_rec_tti[(KD_TCM_LEVELS-1-level_idx)*8+:8] =
          tcm_rec_fields[level_idx*FIELD_W+FIELD_W-1-8*KD_TCM_TTI_OFFSET-:8];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_valid_q <= 1'b0;
      tti_mfas_q  <= 8'd0;
      tti_bytes_q <= {KD_TTI_RX_LAYERS * 8{1'b0}};
    end else begin
      tti_valid_q <= tcm_rec_valid && tcm_rec_qualified;
      if (tcm_rec_valid && tcm_rec_qualified) begin
        tti_mfas_q  <= tcm_rec_mfas;
        tti_bytes_q <= {tcm_rec_sm_tti, tcm_rec_pm_tti, tcm_rec_tti};
      end
    end
  end

  assign rx_tti_valid = tti_valid_q;
  assign rx_tti_mfas  = tti_mfas_q;
  assign rx_tti_bytes = tti_bytes_q;

  // levels
  wire [KD_TCM_LEVELS-1:0] tcm_ais_req;
  wire [KD_TCM_LEVELS-1:0] tcm_start;

  genvar level;
  generate
    for (level = 0; level < KD_TCM_LEVELS; level = level + 1) begin : g_level
      assign tcm_start[level] = dm_start && (dm_level == level + 1);

      kd_tcm_lvl_rx u_lvl_rx (
          .clk             (clk),
          .rst_n           (rst_n),
          .mode            (tcm_rx_mode[level*KD_TCM_MODE_W+:KD_TCM_MODE_W]),
          .ais_en          (tcm_ais_en[level]),
          .bdi_en          (tcm_bdi_en[level]),
          .tim_act         (tcm_tim_act[level]),
          .tim             (tim[level]),
          .lof             (lof),
          .lom             (lom),
          .lane_align      (lane_align),
          .rec_valid       (tcm_rec_valid),
          .rec_qualified   (tcm_rec_qualified),
          .rec_mode        (tcm_rec_mode[level*KD_TCM_MODE_W+:KD_TCM_MODE_W]),
          .rec_field_bip   (tcm_rec_fields[level*FIELD_W+FIELD_W-1-8*KD_TCM_BIP_OFFSET-:8]),
          .rec_field_status(tcm_rec_fields[level*FIELD_W+FIELD_W-1-8*KD_TCM_STAT_OFFSET-:8]),
          .rec_bip         (tcm_rec_bip),
          .rec_bip_ok      (tcm_rec_bip_ok),
          .st_ltc          (st_ltc[level]),
          .st_ais          (st_ais[level]),
          .st_lck          (st_lck[level]),
          .st_oci          (st_oci[level]),
          .st_iae          (st_iae[level]),
          .st_biae         (st_biae[level]),
          .st_bdi          (st_bdi[level]),
          .st_tsf          (st_tsf[level]),
          .ais_req         (tcm_ais_req[level]),
          .bei_back        (tcm_bei_back[level*KD_TCM_BEI_W+:KD_TCM_BEI_W]),
          .bdi_back        (tcm_bdi_back[level]),
          .ev_bip          (ev_bip[level*KD_TCM_BEI_W+:KD_TCM_BEI_W]),
          .ev_bei          (ev_bei[level*KD_TCM_BEI_W+:KD_TCM_BEI_W])
      );

      kd_tcm_dm u_dm (
          .clk          (clk),
          .rst_n        (rst_n),
          .dm_mode      (tcm_dm_mode[level*KD_TCM_MODE_W+:KD_TCM_MODE_W]),
          .start        (tcm_start[level]),
          .tx_dm_word   (tcm_tx_dm_word),
          .rx_dm_word   (tcm_rx_dm_word),
          .rec_valid    (tcm_rec_early_valid),
          .rec_qualified(tcm_rec_early_qualified),
          .rec_dm       (tcm_rec_dm[kd_tcm_dm_bit(level)]),
          .lof          (lof),
          .lom          (lom),
          .lane_align   (lane_align),
          .dm_send      (tcm_dm_send[level]),
          .dm_loop      (tcm_dm_loop[level]),
          .running      (st_dm_running[level]),
          .done         (st_dm_done[level]),
          .failed       (st_dm_failed[level]),
          .result       (dm_result[level*KD_TCM_DM_W+:KD_TCM_DM_W]),
          .ev_done      (ev_dm_done[level]),
          .ev_failed    (ev_dm_failed[level])
      );
    end
  endgenerate

  // squelch request of the sinks
  reg ais_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ais_req_q <= 1'b0;
    end else begin
      ais_req_q <= |tcm_ais_req;
    end
  end

  assign ais_req = ais_req_q;

endmodule
