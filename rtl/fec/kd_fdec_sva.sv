// kd_fdec checks

module kd_fdec_sva (
    clk,
    rst_n,
    step,
    row_done,
    bm_run,
    chk_run,
    rd_step,
    rd_valid,
    corr_active,
    corr_rword,
    dec_en,
    row_ready,
    fill,
    out_valid,
    ev_corr_sym,
    ev_uncorr_cw,
    ram_overflow
);

  `include "kd_frame.vh"

  input logic clk;
  input logic rst_n;
  input logic step;
  input logic row_done;
  input logic bm_run;
  input logic chk_run;
  input logic rd_step;
  input logic rd_valid;
  input logic corr_active;
  input logic [KD_RIDX_W-1:0] corr_rword;
  input logic dec_en;
  input logic row_ready;
  input logic [7:0] fill;
  input logic out_valid;
  input logic [7:0] ev_corr_sym;
  input logic [3:0] ev_uncorr_cw;
  input logic ram_overflow;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // a new row never lands on the solvers or the check of the previous one
  a_row_after_solvers :
  assert property (@(posedge clk) disable iff (in_reset) row_done |-> !bm_run && !chk_run);

  // the corrector loads a row only once the previous one has left
  a_load_after_row :
  assert property (@(posedge clk) disable iff (in_reset)
    rd_step && row_ready |-> !corr_active || (rd_valid && corr_rword == 7'd101));

  // the last decision of a row is read back on the very next step
  a_ready_consumed :
  assert property (@(posedge clk) disable iff (in_reset) row_ready && step |-> rd_step);

  // no decision on a cycle without a step
  a_decision_on_step :
  assert property (@(posedge clk) disable iff (in_reset) dec_en |-> step);

  // the buffer fills once and then reads on every step
  a_fill_range :
  assert property (@(posedge clk) disable iff (in_reset) fill <= 8'd204);

  a_read_every_step :
  assert property (@(posedge clk) disable iff (in_reset) fill == 8'd204 && step |-> rd_step);

  // one word out four cycles after every read
  a_out_after_read :
  assert property (@(posedge clk) disable iff (in_reset) rd_step |-> ##4 out_valid);

  a_out_only_after_read :
  assert property (@(posedge clk) disable iff (in_reset) ##4 out_valid |-> $past(rd_step, 4));

  // event ranges
  a_corr_range :
  assert property (@(posedge clk) disable iff (in_reset) ev_corr_sym <= 8'd40);

  a_uncorr_range :
  assert property (@(posedge clk) disable iff (in_reset) ev_uncorr_cw <= 4'd1);

  a_valid_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(out_valid));

  // the fixed write-to-read distance leaves the RAM's write buffer room
  a_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) !ram_overflow);

endmodule

bind kd_fdec kd_fdec_sva u_kd_fdec_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .step        (step),
    .row_done    (row_done),
    .bm_run      (fdec_bm_run),
    .chk_run     (fdec_chk_run),
    .rd_step     (rd_step),
    .rd_valid    (fdec_rd_valid_r1),
    .corr_active (u_corr.corr_active),
    .corr_rword  (u_corr.corr_rword),
    .dec_en      (dec_en),
    .row_ready   (fdec_row_ready),
    .fill        (fdec_fill),
    .out_valid   (out_valid),
    .ev_corr_sym (ev_corr_sym),
    .ev_uncorr_cw(ev_uncorr_cw),
    .ram_overflow(ram_overflow)
);
