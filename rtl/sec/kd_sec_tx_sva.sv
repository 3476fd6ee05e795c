// Checks on the transmit association controller
module kd_sec_tx_sva (
    clk,
    rst_n,
    cfg_secure,
    key_ld,
    key_ld_slot,
    zeroize,
    aes_blk_valid,
    aes_blk_ctr,
    aes_blk_slot,
    ot_valid,
    ot_mode,
    ot_ks_ok,
    ot_sb,
    out_valid,
    out_data,
    out_widx
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_sec.vh"

  input logic clk;
  input logic rst_n;
  input logic cfg_secure;
  input logic key_ld;
  input logic key_ld_slot;
  input logic zeroize;
  input logic [KD_AES_LANES-1:0] aes_blk_valid;
  input logic [KD_AES_LANES*KD_BLK_W-1:0] aes_blk_ctr;
  input logic [KD_AES_LANES-1:0] aes_blk_slot;
  input logic ot_valid;
  input logic [1:0] ot_mode;
  input logic ot_ks_ok;
  input logic [KD_SB_W-1:0] ot_sb;
  input logic out_valid;
  input logic [KD_WORD_W-1:0] out_data;
  input logic [KD_WIDX_W-1:0] out_widx;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  localparam logic [1:0] MODE_ENC = 2'd1;
  localparam logic [1:0] MODE_LCK = 2'd2;
  localparam int SB_BREAK = 29;

  // last counter and block index issued per slot since its key was loaded
  logic        seen     [2];
  logic [95:0] last     [2];
  logic        order_ok;
  logic        seen_n   [2];
  logic [95:0] last_n   [2];

  always_comb begin
    order_ok = 1'b1;
    seen_n   = seen;
    last_n   = last;
    for (int lane = 0; lane < 3; lane++) begin
      if (aes_blk_valid[lane]) begin
        if (seen_n[aes_blk_slot[lane]] && aes_blk_ctr[128*lane+:96] <= last_n[aes_blk_slot[lane]])
          order_ok = 1'b0;
        seen_n[aes_blk_slot[lane]] = 1'b1;
        last_n[aes_blk_slot[lane]] = aes_blk_ctr[128*lane+:96];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '{1'b0, 1'b0};
    end else begin
      seen <= seen_n;
      last <= last_n;
      if (key_ld) seen[key_ld_slot] <= 1'b0;
      if (zeroize) seen <= '{1'b0, 1'b0};
    end
  end

  // no counter block repeats under one key at the AES input
  assert property (@(posedge clk) disable iff (in_reset) order_ok)
  else $error("counter block at the AES input does not advance under its key");

  // in secure mode payload leaves encrypted with valid keystream, as LCK or in a break
  assert property (@(posedge clk) disable iff (in_reset)
      ot_valid && cfg_secure |-> (ot_mode == MODE_ENC && ot_ks_ok) || ot_mode == MODE_LCK || ot_sb[SB_BREAK])
  else $error("payload word would leave the transmitter in clear");

  // LCK words carry 55 over their payload
  function automatic logic payload_lck(logic [KD_WORD_W-1:0] d, logic [KD_WIDX_W-1:0] widx);
    int rw;
    rw = int'(widx) % 102;
    for (int b = 0; b < 40; b++) begin
      if ((rw == 0 && b >= 16) || (rw >= 1 && rw <= 94) || (rw == 95 && b < 24))
        if (d[319-8*b-:8] != 8'h55) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic ot_lck_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ot_lck_q <= 1'b0;
    else ot_lck_q <= ot_valid && ot_mode == MODE_LCK;
  end

  assert property (@(posedge clk) disable iff (in_reset) out_valid && ot_lck_q |-> payload_lck(
      out_data, out_widx
  ))
  else $error("LCK word left with payload other than 55");

endmodule

bind kd_sec_tx kd_sec_tx_sva u_kd_sec_tx_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_secure   (cfg_secure),
    .key_ld       (key_ld),
    .key_ld_slot  (key_ld_slot),
    .zeroize      (zeroize),
    .aes_blk_valid(aes_blk_valid),
    .aes_blk_ctr  (aes_blk_ctr),
    .aes_blk_slot (aes_blk_slot),
    .ot_valid     (ot_valid),
    .ot_mode      (ot_mode),
    .ot_ks_ok     (ot_ks_ok),
    .ot_sb        (ot_sb),
    .out_valid    (out_valid),
    .out_data     (out_data),
    .out_widx     (out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W])
);
