// BIP-8 over columns 15-3824 of each frame, kept for the two frames before the current one
module kd_ohp_bip (
    clk,
    rst_n,
    valid,
    widx,
    data,
    word_ok,
    restart,
    bip_prev2,
    bip_prev2_ok
);

  `include "kd_frame.vh"

  input wire clk;
  input wire rst_n;
  input wire valid;
  input wire [KD_WIDX_W-1:0] widx;
  input wire [KD_WORD_W-1:0] data;
  input wire word_ok;
  input wire restart;
  output reg [7:0] bip_prev2;
  output reg bip_prev2_ok;

  localparam [KD_WIDX_W-1:0] LAST_WORD = KD_FRAME_WORDS - 1;

  // word position in its row
  wire row_first = (widx == 9'd0) || (widx == 9'd102) || (widx == 9'd204) || (widx == 9'd306);
  wire row_w95 = (widx == 9'd95) || (widx == 9'd197) || (widx == 9'd299) || (widx == 9'd401);
  wire row_fec = ((widx >= 9'd96) && (widx <= 9'd101)) || ((widx >= 9'd198) && (widx <= 9'd203)) ||
                 ((widx >= 9'd300) && (widx <= 9'd305)) || ((widx >= 9'd402) && (widx <= 9'd407));

  // byte groups 0-13, 14-23 and 24-39
  reg [7:0] xor_head;
  reg [7:0] xor_mid;
  reg [7:0] xor_tail;
  integer byte_idx;

  always @* begin
    xor_head = 8'd0;
    xor_mid  = 8'd0;
    xor_tail = 8'd0;
    for (byte_idx = 0; byte_idx < 14; byte_idx = byte_idx + 1) begin
      xor_head = xor_head ^ data[319-8*byte_idx-:8];
    end
    for (byte_idx = 14; byte_idx < 24; byte_idx = byte_idx + 1) begin
      xor_mid = xor_mid ^ data[319-8*byte_idx-:8];
    end
    for (byte_idx = 24; byte_idx < 40; byte_idx = byte_idx + 1) begin
      xor_tail = xor_tail ^ data[319-8*byte_idx-:8];
    end
  end

  reg [7:0] word_bip;
  always @* begin
    if (row_fec) begin
      word_bip = 8'd0;
    end else if (row_first) begin
      word_bip = xor_mid ^ xor_tail;
    end else if (row_w95) begin
      word_bip = xor_head ^ xor_mid;
    end else begin
      word_bip = xor_head ^ xor_mid ^ xor_tail;
    end
  end

  // A frame's sum is trusted only when its words came in order from word 0.
  reg  [          7:0] acc_q;
  reg                  acc_ok_q;
  reg  [KD_WIDX_W-1:0] widx_q;
  reg  [          7:0] bip_prev1;
  reg                  bip_prev1_ok;

  wire                 first = (widx == 9'd0);
  wire                 in_order = first || (widx == widx_q + 9'd1);
  wire [          7:0] acc_next = first ? word_bip : (acc_q ^ word_bip);
  wire                 acc_ok_next = (first || (acc_ok_q && !restart)) && in_order && word_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q        <= 8'd0;
      acc_ok_q     <= 1'b0;
      widx_q       <= LAST_WORD;
      bip_prev1    <= 8'd0;
      bip_prev1_ok <= 1'b0;
      bip_prev2    <= 8'd0;
      bip_prev2_ok <= 1'b0;
    end else if (valid) begin
      acc_q    <= acc_next;
      acc_ok_q <= acc_ok_next;
      widx_q   <= widx;
      if (restart) begin
        bip_prev1_ok <= 1'b0;
        bip_prev2_ok <= 1'b0;
      end else if (widx == LAST_WORD) begin
        bip_prev1    <= acc_next;
        bip_prev1_ok <= acc_ok_next;
        bip_prev2    <= bip_prev1;
        bip_prev2_ok <= bip_prev1_ok;
      end
    end
  end

endmodule
