// Iterative AES-256 encryption for the key-exchange engine, one round a cycle.
// The key schedule runs beside the rounds in a two round-key window, so round key i+1 is
// derived from keys i-1 and i while round i is applied. A block takes 15 cycles from start to
// done, and the result stays in the state register until the next start or clear.
module kd_kex_aes (
    pclk,
    presetn,
    clear,
    start,
    key,
    block_in,
    done,
    block_out
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_kex.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire pclk;
  input wire presetn;
  input wire clear;
  input wire start;
  input wire [KD_KEX_KEY_W-1:0] key;
  input wire [KD_KEX_BLK_W-1:0] block_in;
  output reg done;
  output wire [KD_KEX_BLK_W-1:0] block_out;

  localparam BLK_W = KD_KEX_BLK_W;
  localparam WORD_W = 32;
  localparam ROUND_W = 4;
  localparam [ROUND_W-1:0] LAST_ROUND = 4'd14;

  reg [BLK_W-1:0] aes_state;
  reg [BLK_W-1:0] aes_key_prev;
  reg [BLK_W-1:0] aes_key_cur;
  reg [ROUND_W-1:0] aes_round;
  reg aes_busy;

  wire aes_last = aes_round == LAST_ROUND;

  function automatic [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
    end
  endfunction

  // round datapath
  // We take SubBytes and ShiftRows from the last-round form of kd_aes_round with a zero key and
  // mix the columns here, so that one set of sixteen S-boxes serves every round.
  wire [BLK_W-1:0] aes_shifted;
  wire [BLK_W-1:0] aes_mixed;

  kd_aes_round #(
      .LAST(1)
  ) u_round (
      .state_in (aes_state),
      .round_key({BLK_W{1'b0}}),
      .state_out(aes_shifted)
  );

  genvar col;
  generate
    for (col = 0; col < 4; col = col + 1) begin : g_mix
      wire [7:0] b0 = aes_shifted[127-32*col-:8];
      wire [7:0] b1 = aes_shifted[119-32*col-:8];
      wire [7:0] b2 = aes_shifted[111-32*col-:8];
      wire [7:0] b3 = aes_shifted[103-32*col-:8];
      assign aes_mixed[127-32*col-:8] = xtime(b0) ^ xtime(b1) ^ b1 ^ b2 ^ b3;
      assign aes_mixed[119-32*col-:8] = b0 ^ xtime(b1) ^ xtime(b2) ^ b2 ^ b3;
      assign aes_mixed[111-32*col-:8] = b0 ^ b1 ^ xtime(b2) ^ xtime(b3) ^ b3;
      assign aes_mixed[103-32*col-:8] = xtime(b0) ^ b0 ^ b1 ^ b2 ^ xtime(b3);
    end
  endgenerate

  wire [BLK_W-1:0] aes_round_out = (aes_last ? aes_shifted : aes_mixed) ^ aes_key_cur;

  // next round key
  // Key i+1 takes RotWord and Rcon when i+1 is even, that is in odd rounds, and SubWord alone
  // otherwise.
  wire [WORD_W-1:0] aes_key_tail = aes_key_cur[WORD_W-1:0];
  wire [WORD_W-1:0] aes_sub_in = aes_round[0] ?
      {aes_key_tail[23:0], aes_key_tail[31:24]} : aes_key_tail;
  wire [WORD_W-1:0] aes_sub_out;
  wire [7:0] aes_rcon = aes_round[0] ? (8'h01 << aes_round[3:1]) : 8'h00;
  wire [WORD_W-1:0] aes_temp = aes_sub_out ^ {aes_rcon, 24'h000000};
  wire [WORD_W-1:0] aes_next_w0 = aes_key_prev[127:96] ^ aes_temp;
  wire [WORD_W-1:0] aes_next_w1 = aes_key_prev[95:64] ^ aes_next_w0;
  wire [WORD_W-1:0] aes_next_w2 = aes_key_prev[63:32] ^ aes_next_w1;
  wire [WORD_W-1:0] aes_next_w3 = aes_key_prev[31:0] ^ aes_next_w2;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_sub_word
      kd_aes_sbox u_sbox (
          .in_byte (aes_sub_in[31-8*byte_index-:8]),
          .out_byte(aes_sub_out[31-8*byte_index-:8])
      );
    end
  endgenerate

  // control
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      aes_busy <= 1'b0;
      done <= 1'b0;
      aes_round <= {ROUND_W{1'b0}};
    end else if (clear) begin
      aes_busy <= 1'b0;
      done <= 1'b0;
      aes_round <= {ROUND_W{1'b0}};
    end else if (start) begin
      aes_busy <= 1'b1;
      done <= 1'b0;
      aes_round <= 4'd1;
    end else if (aes_busy) begin
      aes_busy <= !aes_last;
      done <= aes_last;
      aes_round <= aes_last ? {ROUND_W{1'b0}} : aes_round + 4'd1;
    end else begin
      done <= 1'b0;
    end
  end

  // state and key window
  // The window is emptied after the last round, so the engine holds no round key between blocks.
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      aes_state <= {BLK_W{1'b0}};
      aes_key_prev <= {BLK_W{1'b0}};
      aes_key_cur <= {BLK_W{1'b0}};
    end else if (clear) begin
      aes_state <= {BLK_W{1'b0}};
      aes_key_prev <= {BLK_W{1'b0}};
      aes_key_cur <= {BLK_W{1'b0}};
    end else if (start) begin
      aes_state <= block_in ^ key[KD_KEX_KEY_W-1-:BLK_W];
      aes_key_prev <= key[KD_KEX_KEY_W-1-:BLK_W];
      aes_key_cur <= key[BLK_W-1:0];
    end else if (aes_busy) begin
      aes_state <= aes_round_out;
      aes_key_prev <= aes_last ? {BLK_W{1'b0}} : aes_key_cur;
      aes_key_cur <= aes_last ? {BLK_W{1'b0}} :
          {aes_next_w0, aes_next_w1, aes_next_w2, aes_next_w3};
    end
  end

  assign block_out = aes_state;

endmodule
