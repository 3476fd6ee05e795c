// AAD blocks of one SMF, gathered from the overhead as it passes (both directions)
module kd_sec_tx_aad (
    clk,
    rst_n,
    word_valid,
    smf_start,
    widx,
    frame,
    pm_bytes,
    opu_bytes,
    hdr,
    aad_valid,
    aad_data
);

  `include "kd_sec_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire word_valid;
  input wire smf_start;
  input wire [KD_WIDX_W-1:0] widx;
  input wire [3:0] frame;
  input wire [15:0] pm_bytes;
  input wire [15:0] opu_bytes;
  input wire [79:0] hdr;
  output reg aad_valid;
  output reg [KD_BLK_W-1:0] aad_data;

  // bytes of this word in AAD order
  reg [ 2:0] aad_n;
  reg [31:0] aad_bytes;
  always @(*) begin
    aad_n = 3'd0;
    aad_bytes = 32'h0;
    if (word_valid) begin
      case (widx)
        9'd0, 9'd102, 9'd306: begin
          aad_n = 3'd2;
          aad_bytes = {opu_bytes, 16'h0};
        end
        9'd204: begin
          aad_n = 3'd4;
          aad_bytes = {pm_bytes, opu_bytes};
        end
        default: ;
      endcase
    end
  end

  // append to a two-block window and emit the first block once full
  reg [3:0] aad_fill;
  reg [KD_BLK_W-1:0] aad_acc;
  reg [2*KD_BLK_W-1:0] aad_win;
  reg [4:0] aad_total;
  wire [3:0] aad_fill_eff = smf_start ? 4'd0 : aad_fill;
  integer b;
  always @(*) begin
    aad_win = smf_start ? 256'h0 : {aad_acc, 128'h0};
    for (b = 0; b < 4; b = b + 1)
    if (b < aad_n) aad_win[255-8*({28'h0, aad_fill_eff}+b)-:8] = aad_bytes[31-8*b-:8];
    aad_total = {1'b0, aad_fill_eff} + {2'b00, aad_n};
  end

  // the header block follows frame 15 row 4, which left the window empty
  wire hdr_blk = word_valid && widx == 9'd307 && frame == 4'd15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aad_valid <= 1'b0;
      aad_fill  <= 4'd0;
    end else begin
      aad_valid <= word_valid && (hdr_blk || aad_total >= 5'd16);
      if (word_valid) aad_fill <= aad_total[3:0];
    end
  end

  always @(posedge clk) begin
    if (hdr_blk) aad_data <= {hdr, 48'h0};
    else aad_data <= aad_win[255:128];
    if (word_valid) aad_acc <= (aad_total >= 5'd16) ? aad_win[127:0] : aad_win[255:128];
  end

endmodule
