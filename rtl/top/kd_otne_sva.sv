// kd_otne checks

module kd_otne_sva (
    input logic clk,
    input logic rst_n,
    input logic dp_hold,
    input logic line_tx_valid,
    input logic client_rx_valid,
    input logic key_ld_tx,
    input logic key_ld_rx,
    input logic key_ld_slot,
    input logic zeroize,
    input logic [1:0] st_tx_slot_ready,
    input logic [1:0] st_rx_slot_ready
);

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // held as in reset until the configuration lands
  a_hold_outputs_quiet :
  assert property (@(posedge clk) disable iff (in_reset) dp_hold |-> !line_tx_valid && !client_rx_valid);

  // only a datapath reset starts a hold
  a_hold_after_reset_only :
  assert property (@(posedge clk) disable iff (in_reset) !dp_hold |=> !dp_hold);

  // A slot drops its ready only after a load of it or a zeroize. The ready of kd_aes and that of the
  // GHASH table must never both show a reloaded slot, even for one cycle.
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      a_tx_ready_holds :
      assert property (@(posedge clk) disable iff (in_reset)
        st_tx_slot_ready[slot] && !zeroize && !(key_ld_tx && key_ld_slot == slot) |=>
          st_tx_slot_ready[slot]);

      a_rx_ready_holds :
      assert property (@(posedge clk) disable iff (in_reset)
        st_rx_slot_ready[slot] && !zeroize && !(key_ld_rx && key_ld_slot == slot) |=>
          st_rx_slot_ready[slot]);
    end
  endgenerate

endmodule

bind kd_otne kd_otne_sva u_kd_otne_sva (
    .clk             (clk),
    .rst_n           (dp_rst_n),
    .dp_hold         (dp_hold),
    .line_tx_valid   (line_tx_valid),
    .client_rx_valid (client_rx_valid),
    .key_ld_tx       (key_ld_tx),
    .key_ld_rx       (key_ld_rx),
    .key_ld_slot     (key_ld_slot),
    .zeroize         (zeroize),
    .st_tx_slot_ready(st_tx_slot_ready),
    .st_rx_slot_ready(st_rx_slot_ready)
);
