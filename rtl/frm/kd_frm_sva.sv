// kd_frm checks

module kd_frm_sva (
    clk,
    rst_n,
    txg_in_valid,
    txg_out_valid,
    txg_out_sof,
    txg_out_widx,
    ev_sof_err,
    ev_mfas_err,
    txg_cand_count,
    scr_in_valid,
    scr_out_valid,
    rx_in_valid,
    rx_out_valid,
    rx_out_sof,
    rx_out_widx,
    oof,
    lof,
    oom,
    lom
);

  `include "kd_frame.vh"

  input logic clk;
  input logic rst_n;
  input logic txg_in_valid;
  input logic txg_out_valid;
  input logic txg_out_sof;
  input logic [KD_WIDX_W-1:0] txg_out_widx;
  input logic ev_sof_err;
  input logic ev_mfas_err;
  input logic [1:0] txg_cand_count;
  input logic scr_in_valid;
  input logic scr_out_valid;
  input logic rx_in_valid;
  input logic rx_out_valid;
  input logic rx_out_sof;
  input logic [KD_WIDX_W-1:0] rx_out_widx;
  input logic oof;
  input logic lof;
  input logic oom;
  input logic lom;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // cycles since reset release; words that entered during reset are dropped
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= 2'd0;
    else if (settle_q != 2'd3) settle_q <= settle_q + 2'd1;
  end

  // fixed delays, one word out for every word in
  a_txg_delay :
  assert property (@(posedge clk) disable iff (in_reset) settle_q == 2'd3 |-> txg_out_valid == $past(
      txg_in_valid, 3
  ));

  a_scr_delay :
  assert property (@(posedge clk) disable iff (in_reset) settle_q != 2'd0 |-> scr_out_valid == $past(
      scr_in_valid
  ));

  a_rx_delay :
  assert property (@(posedge clk) disable iff (in_reset) settle_q == 2'd3 |-> rx_out_valid == $past(
      rx_in_valid, 3
  ));

  // grids
  a_txg_grid :
  assert property (@(posedge clk) disable iff (in_reset)
    txg_out_valid |-> txg_out_widx < 9'd408 && txg_out_sof == (txg_out_widx == 9'd0));

  a_rx_grid :
  assert property (@(posedge clk) disable iff (in_reset)
    rx_out_valid |-> rx_out_widx < 9'd408 && rx_out_sof == (rx_out_widx == 9'd0));

  // transmit events
  a_events_with_word :
  assert property (@(posedge clk) disable iff (in_reset)
    (ev_sof_err || ev_mfas_err) |-> txg_out_valid);

  a_cand_below_move :
  assert property (@(posedge clk) disable iff (in_reset) txg_cand_count < 2'd3);

  // integrated defects move only while their fast state agrees
  a_lof_rise :
  assert property (@(posedge clk) disable iff (in_reset) $rose(lof) |-> $past(oof));

  a_lof_fall :
  assert property (@(posedge clk) disable iff (in_reset) $fell(lof) |-> !$past(oof));

  a_lom_rise :
  assert property (@(posedge clk) disable iff (in_reset) $rose(lom) |-> $past(oom));

  a_lom_fall :
  assert property (@(posedge clk) disable iff (in_reset) $fell(lom) |-> !$past(oom));

  a_levels_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(
      {oof, lof, oom, lom, txg_out_valid, scr_out_valid, rx_out_valid}
  ));

endmodule

bind kd_frm kd_frm_sva u_kd_frm_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .txg_in_valid  (txg_in_valid),
    .txg_out_valid (txg_out_valid),
    .txg_out_sof   (txg_out_sb[KD_SB_SOF]),
    .txg_out_widx  (txg_out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W]),
    .ev_sof_err    (ev_sof_err),
    .ev_mfas_err   (ev_mfas_err),
    .txg_cand_count(u_txgen.txg_cand_count_q),
    .scr_in_valid  (scr_in_valid),
    .scr_out_valid (scr_out_valid),
    .rx_in_valid   (rx_in_valid),
    .rx_out_valid  (rx_out_valid),
    .rx_out_sof    (rx_out_sb[KD_SB_SOF]),
    .rx_out_widx   (rx_out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W]),
    .oof           (oof),
    .lof           (lof),
    .oom           (oom),
    .lom           (lom)
);
