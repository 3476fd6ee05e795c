// Checks on the receive datapath
module kd_sec_rx_sva (
    input logic clk,
    input logic rst_n,
    input logic cfg_secure,
    input logic key_ld,
    input logic key_ld_slot,
    input logic zeroize,
    input logic in_valid,
    input logic rx_ghs_on,
    input logic ghs_in_slot,
    input logic ghs_in_abort
);

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // a load of the other slot in a gap leaves the hash of the SMF in progress alone
  assert property (@(posedge clk) disable iff (in_reset)
      rx_ghs_on && key_ld && key_ld_slot != ghs_in_slot && !in_valid && !zeroize && cfg_secure
      |=> !ghs_in_abort)
  else $error("a key load of the standby slot ended the receive GHASH");

endmodule

bind kd_sec_rx kd_sec_rx_sva u_kd_sec_rx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_secure  (cfg_secure),
    .key_ld      (key_ld),
    .key_ld_slot (key_ld_slot),
    .zeroize     (zeroize),
    .in_valid    (in_valid),
    .rx_ghs_on   (rx_ghs_on),
    .ghs_in_slot (ghs_in_slot),
    .ghs_in_abort(ghs_in_abort)
);
