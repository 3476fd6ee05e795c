// kd_tcm checks

module kd_tcm_sva (
    clk,
    rst_n,
    cfg_tx_mode,
    cfg_rx_mode,
    cfg_dm_mode,
    tx_in_valid,
    tx_in_data,
    tx_in_sb,
    tx_out_valid,
    tx_out_data,
    tx_out_sb,
    rx_in_valid,
    rx_in_data,
    rx_in_sb,
    rx_out_valid,
    rx_out_data,
    rx_out_sb,
    st_dm_running,
    st_dm_done,
    st_dm_failed,
    ev_dm_done,
    ev_dm_failed,
    gcc_tx_en,
    gcc_tx_word,
    gcc_tx_avail,
    gcc_tx_pop,
    gcc_rx_en,
    gcc_rx_valid
);


  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_tcm.vh"

  input logic clk;
  input logic rst_n;
  input logic [KD_TCM_LEVELS-1:0] cfg_tx_mode;
  input logic [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_rx_mode;
  input logic [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_dm_mode;
  input logic tx_in_valid;
  input logic [KD_WORD_W-1:0] tx_in_data;
  input logic [KD_SB_W-1:0] tx_in_sb;
  input logic tx_out_valid;
  input logic [KD_WORD_W-1:0] tx_out_data;
  input logic [KD_SB_W-1:0] tx_out_sb;
  input logic rx_in_valid;
  input logic [KD_WORD_W-1:0] rx_in_data;
  input logic [KD_SB_W-1:0] rx_in_sb;
  input logic rx_out_valid;
  input logic [KD_WORD_W-1:0] rx_out_data;
  input logic [KD_SB_W-1:0] rx_out_sb;
  input logic [KD_TCM_LEVELS-1:0] st_dm_running;
  input logic [KD_TCM_LEVELS-1:0] st_dm_done;
  input logic [KD_TCM_LEVELS-1:0] st_dm_failed;
  input logic [KD_TCM_LEVELS-1:0] ev_dm_done;
  input logic [KD_TCM_LEVELS-1:0] ev_dm_failed;
  input logic gcc_tx_en;
  input logic [KD_GCC_W-1:0] gcc_tx_word;
  input logic gcc_tx_avail;
  input logic gcc_tx_pop;
  input logic gcc_rx_en;
  input logic gcc_rx_valid;

  // disable iff reads the reset through this wire, so lint sees no synchronous use of it
  wire in_reset = !rst_n;

  localparam FIELD_W = 8 * KD_TCM_FIELD_BYTES;

  // fixed stage delays, sideband untouched
  a_tx_valid_delay :
  assert property (@(posedge clk) disable iff (in_reset) ##KD_TCM_TX_DELAY tx_out_valid == $past(
      tx_in_valid, KD_TCM_TX_DELAY
  ));

  a_tx_sb_delay :
  assert property (@(posedge clk) disable iff (in_reset)
    ##KD_TCM_TX_DELAY tx_out_valid |-> tx_out_sb == $past(
      tx_in_sb, KD_TCM_TX_DELAY
  ));

  a_rx_valid_delay :
  assert property (@(posedge clk) disable iff (in_reset) ##KD_TCM_RX_DELAY rx_out_valid == $past(
      rx_in_valid, KD_TCM_RX_DELAY
  ));

  a_rx_sb_delay :
  assert property (@(posedge clk) disable iff (in_reset)
    ##KD_TCM_RX_DELAY rx_out_valid |-> rx_out_sb == $past(
      rx_in_sb, KD_TCM_RX_DELAY
  ));

  // modes as the stages take them, at word 0 of their direction
  logic [KD_TCM_LEVELS-1:0] tx_source_q;
  logic [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] tx_dm_q;
  logic [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] rx_mode_q;
  wire [KD_WIDX_W-1:0] tx_widx = tx_in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [KD_WIDX_W-1:0] rx_widx = rx_in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_source_q <= '0;
      tx_dm_q     <= '0;
      rx_mode_q   <= '0;
    end else begin
      if (tx_in_valid && tx_widx == 9'd0) begin
        tx_source_q <= cfg_tx_mode;
        tx_dm_q     <= cfg_dm_mode;
      end
      if (rx_in_valid && rx_widx == 9'd0) begin
        rx_mode_q <= cfg_rx_mode;
      end
    end
  end

  // bits a stage may change in the word at its input
  logic [KD_WORD_W-1:0] tx_free;
  logic [KD_WORD_W-1:0] rx_sunk;

  always_comb begin
    tx_free = '0;
    rx_sunk = '0;
    if (tx_widx == 9'd0) tx_free[KD_WORD_W-1-8*KD_SM_TTI_BYTE-:8] = 8'hFF;
    if (tx_widx == KD_WIDX_W'(KD_GCC_WORD) && gcc_tx_en) tx_free[KD_WORD_W-1-:KD_GCC_W] = '1;
    for (int level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx++) begin
      if (tx_widx == KD_WIDX_W'(kd_tcm_word(level_idx)) && tx_source_q[level_idx]) begin
        tx_free[KD_WORD_W-1-8*kd_tcm_first_byte(level_idx)-:FIELD_W] = '1;
      end
      if (tx_widx == KD_TCM_WORD_A &&
          (tx_dm_q[level_idx*KD_TCM_MODE_W+:KD_TCM_MODE_W] == KD_TCM_DM_LOOPBACK ||
           tx_dm_q[level_idx*KD_TCM_MODE_W+:KD_TCM_MODE_W] == KD_TCM_DM_ORIGINATE)) begin
        tx_free[KD_WORD_W-1-8*KD_TCM_DM_BYTE-7+kd_tcm_dm_bit(level_idx)] = 1'b1;
      end
      if (rx_widx == KD_WIDX_W'(kd_tcm_word(
              level_idx
          )) && rx_mode_q[level_idx*KD_TCM_MODE_W+:KD_TCM_MODE_W] == KD_TCM_RX_SINK) begin
        rx_sunk[KD_WORD_W-1-8*kd_tcm_first_byte(level_idx)-:FIELD_W] = '1;
      end
    end
  end

  // transparent levels and the DMti bits they pass are never changed on transmit
  a_tx_transparent_kept :
  assert property (@(posedge clk) disable iff (in_reset)
    ##KD_TCM_TX_DELAY tx_out_valid |->
      ((tx_out_data ^ $past(
      tx_in_data, KD_TCM_TX_DELAY
  )) & ~$past(
      tx_free, KD_TCM_TX_DELAY
  )) == '0);

  // the channel bytes carry the buffer head, or flags when the buffer is empty
  wire [KD_GCC_W-1:0] gcc_expected = gcc_tx_avail ? gcc_tx_word : KD_GCC_FLAGS;

  a_gcc_pop_word :
  assert property (@(posedge clk) disable iff (in_reset)
    gcc_tx_pop == (tx_in_valid && tx_widx == KD_WIDX_W'(KD_GCC_WORD) && gcc_tx_en));

  a_gcc_inserted :
  assert property (@(posedge clk) disable iff (in_reset) ##KD_TCM_TX_DELAY tx_out_valid && $past(
      gcc_tx_pop, KD_TCM_TX_DELAY
  ) |-> tx_out_data[KD_WORD_W-1-:KD_GCC_W] == $past(
      gcc_expected, KD_TCM_TX_DELAY
  ));

  a_gcc_item_enabled :
  assert property (@(posedge clk) disable iff (in_reset) gcc_rx_valid |-> $past(gcc_rx_en));

  // monitors and transparent levels never change a byte on receive, sinks give zeros
  a_rx_monitor_kept :
  assert property (@(posedge clk) disable iff (in_reset)
    ##KD_TCM_RX_DELAY rx_out_valid |->
      ((rx_out_data ^ $past(
      rx_in_data, KD_TCM_RX_DELAY
  )) & ~$past(
      rx_sunk, KD_TCM_RX_DELAY
  )) == '0);

  a_rx_sink_zero :
  assert property (@(posedge clk) disable iff (in_reset)
    ##KD_TCM_RX_DELAY rx_out_valid |-> (rx_out_data & $past(
      rx_sunk, KD_TCM_RX_DELAY
  )) == '0);

  // a measurement ends once, with a result or a failure
  a_dm_end_exclusive :
  assert property (@(posedge clk) disable iff (in_reset) (ev_dm_done & ev_dm_failed) == '0);

  a_dm_status_exclusive :
  assert property (@(posedge clk) disable iff (in_reset)
    ((st_dm_running & st_dm_done) | (st_dm_running & st_dm_failed) | (st_dm_done & st_dm_failed)) == '0);

endmodule

bind kd_tcm kd_tcm_sva u_kd_tcm_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_tx_mode  (cfg_tx_mode),
    .cfg_rx_mode  (cfg_rx_mode),
    .cfg_dm_mode  (cfg_dm_mode),
    .tx_in_valid  (tx_in_valid),
    .tx_in_data   (tx_in_data),
    .tx_in_sb     (tx_in_sb),
    .tx_out_valid (tx_out_valid),
    .tx_out_data  (tx_out_data),
    .tx_out_sb    (tx_out_sb),
    .rx_in_valid  (rx_in_valid),
    .rx_in_data   (rx_in_data),
    .rx_in_sb     (rx_in_sb),
    .rx_out_valid (rx_out_valid),
    .rx_out_data  (rx_out_data),
    .rx_out_sb    (rx_out_sb),
    .st_dm_running(st_dm_running),
    .st_dm_done   (st_dm_done),
    .st_dm_failed (st_dm_failed),
    .ev_dm_done   (ev_dm_done),
    .ev_dm_failed (ev_dm_failed),
    .gcc_tx_en    (gcc_tx_en),
    .gcc_tx_word  (gcc_tx_word),
    .gcc_tx_avail (gcc_tx_avail),
    .gcc_tx_pop   (gcc_tx_pop),
    .gcc_rx_en    (gcc_rx_en),
    .gcc_rx_valid (gcc_rx_valid)
);
