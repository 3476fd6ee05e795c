// Transmit counter blocks never repeat under one key

module kd_aes_norepeat_sva #(
    parameter LANES = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 zeroize,
    input logic                 key_ld,
    input logic                 key_ld_slot,
    input logic [    LANES-1:0] blk_valid,
    input logic [LANES*128-1:0] blk_ctr,
    input logic [    LANES-1:0] blk_slot
);

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  // The transmitter issues the payload counters of an SMF in rising order from
  // cycle to cycle and J0 once, so we keep per key and IV the highest payload
  // counter so far and whether J0 went. Lanes of one cycle may come in any order.
  // A key load or zeroize starts the slot afresh.
  int unsigned last_ctr[2][bit [95:0]];
  bit j0_sent[2][bit [95:0]];
  logic [LANES-1:0] repeat_seen;

  // The scoreboards take a lane's block at once, in a function, so that a delete() below sees every
  // write before it. With nonblocking writes Verilator keeps the entries that a delete() in the same
  // block removes.
  function automatic void note_block(int lane);
    bit [95:0] iv = blk_ctr[lane*128+32+:96];
    int unsigned ctr = blk_ctr[lane*128+:32];
    bit slot = blk_slot[lane];
    if (ctr == 1) begin
      j0_sent[slot][iv] = 1'b1;
    end else if (!last_ctr[slot].exists(iv) || ctr > last_ctr[slot][iv]) begin
      last_ctr[slot][iv] = ctr;
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        last_ctr[slot].delete();
        j0_sent[slot].delete();
      end
    end else if (zeroize) begin
      for (int slot = 0; slot < 2; slot++) begin
        last_ctr[slot].delete();
        j0_sent[slot].delete();
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (blk_valid[lane]) note_block(lane);
      end
      if (key_ld) begin
        last_ctr[key_ld_slot].delete();
        j0_sent[key_ld_slot].delete();
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic bit [95:0] iv = blk_ctr[lane*128+32+:96];
      automatic int unsigned ctr = blk_ctr[lane*128+:32];
      automatic bit slot = blk_slot[lane];
      repeat_seen[lane] = 1'b0;
      if (blk_valid[lane]) begin
        if (ctr == 1) begin
          repeat_seen[lane] = j0_sent[slot].exists(iv);
        end else if (last_ctr[slot].exists(iv)) begin
          repeat_seen[lane] = ctr <= last_ctr[slot][iv];
        end
        for (int other = 0; other < lane; other++) begin
          if (blk_valid[other] && blk_slot[other] == slot && blk_ctr[other*128+:128] ==
              blk_ctr[lane*128+:128]) begin
            repeat_seen[lane] = 1'b1;
          end
        end
      end
    end
  end

  a_no_counter_repeat :
  assert property (@(posedge clk) disable iff (in_reset || zeroize) repeat_seen == '0);

endmodule

// transmit direction only, because the receiver may run a failed SMF again
bind kd_otne kd_aes_norepeat_sva #(
    .LANES(KD_AES_LANES)
) u_aes_tx_norepeat_sva (
    .clk        (clk),
    .rst_n      (dp_rst_n),
    .zeroize    (zeroize),
    .key_ld     (key_ld_tx),
    .key_ld_slot(key_ld_slot),
    .blk_valid  (aes_tx_blk_valid),
    .blk_ctr    (aes_tx_blk_ctr),
    .blk_slot   (aes_tx_blk_slot)
);
