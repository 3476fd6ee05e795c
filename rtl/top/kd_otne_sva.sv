// kd_otne checks

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_otne_sva (
    input logic clk,
    input logic rst_n,
    input logic dp_hold,
    input logic line_tx_valid,
    input logic client_rx_valid
);

  // held as in reset until the configuration lands
  a_hold_outputs_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dp_hold |-> !line_tx_valid && !client_rx_valid);

  // only a datapath reset starts a hold
  a_hold_after_reset_only :
  assert property (@(posedge clk) disable iff (!rst_n) !dp_hold |=> !dp_hold);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind kd_otne kd_otne_sva u_kd_otne_sva (
    .clk            (clk),
    .rst_n          (dp_rst_n),
    .dp_hold        (dp_hold),
    .line_tx_valid  (line_tx_valid),
    .client_rx_valid(client_rx_valid)
);
