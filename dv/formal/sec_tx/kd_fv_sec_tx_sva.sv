// Transmit counter allocation as a concurrent assertion: under one key of a slot, the requests
// for each AID and multiframe counter carry strictly rising block indexes

// The disable conditions read rst_n inside clocked properties, which Verilator flags.
/* verilator lint_off SYNCASYNCNET */
module kd_fv_sec_tx_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         key_ld,
    input logic         key_ld_slot,
    input logic         zeroize,
    input logic [  2:0] aes_blk_valid,
    input logic [383:0] aes_blk_ctr,
    input logic [  2:0] aes_blk_slot
);

  // highest block index so far per slot, AID and counter
  int unsigned last_blk     [2][bit [95:0]];
  logic        order_ok;
  int          requests = 0;

  always_comb begin
    int unsigned seen[2][bit [95:0]];
    seen = last_blk;
    order_ok = 1'b1;
    for (int lane = 0; lane < 3; lane++) begin
      if (aes_blk_valid[lane]) begin
        automatic bit [95:0] iv = {aes_blk_ctr[128*lane+32+:96]};
        automatic int unsigned blk = aes_blk_ctr[128*lane+:16];
        automatic logic slot = aes_blk_slot[lane];
        if (seen[slot].exists(iv) && blk <= seen[slot][iv]) order_ok = 1'b0;
        seen[slot][iv] = blk;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_blk[0].delete();
      last_blk[1].delete();
    end else begin
      for (int lane = 0; lane < 3; lane++) begin
        if (aes_blk_valid[lane]) begin
          last_blk[aes_blk_slot[lane]][aes_blk_ctr[128*lane+32+:96]] = aes_blk_ctr[128*lane+:16];
          requests++;
        end
      end
      if (zeroize) begin
        last_blk[0].delete();
        last_blk[1].delete();
      end else if (key_ld) begin
        last_blk[key_ld_slot].delete();
      end
    end
  end

  a_blocks_rise :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("a counter block repeats, or comes out of order, under one key");

endmodule

bind kd_sec_tx kd_fv_sec_tx_sva u_fv_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .key_ld       (key_ld),
    .key_ld_slot  (key_ld_slot),
    .zeroize      (zeroize),
    .aes_blk_valid(aes_blk_valid),
    .aes_blk_ctr  (aes_blk_ctr),
    .aes_blk_slot (aes_blk_slot)
);
