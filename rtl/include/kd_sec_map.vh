// where payload, keystream and security overhead sit in a word

localparam [7:0] KD_SEC_HDR_RESERVED = 8'h00;

// row of a word index
function [1:0] kd_sec_row;
  input [KD_WIDX_W-1:0] word_index;
  begin
    if (word_index >= KD_ROW3_FIRST) kd_sec_row = 2'd3;
    else if (word_index >= KD_ROW2_FIRST) kd_sec_row = 2'd2;
    else if (word_index >= KD_ROW_WORDS) kd_sec_row = 2'd1;
    else kd_sec_row = 2'd0;
  end
endfunction

// keystream of a word: an even word takes lanes 0 and 1 and the upper half of lane 2, an odd
// word the half block carried over from the word before and then lanes 0 and 1
function [KD_WORD_W-1:0] kd_sec_ks_word;
  input ks_odd;
  input [KD_BLK_W/2-1:0] ks_carry;
  // the lower half of lane 2 is the next carry, which the caller keeps
  /* verilator lint_off UNUSEDSIGNAL */
  input [KD_AES_LANES*KD_BLK_W-1:0] ks_lanes;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    if (ks_odd) begin
      kd_sec_ks_word = {ks_carry, ks_lanes[0+:KD_BLK_W], ks_lanes[KD_BLK_W+:KD_BLK_W]};
    end else begin
      kd_sec_ks_word = {
        ks_lanes[0+:KD_BLK_W],
        ks_lanes[KD_BLK_W+:KD_BLK_W],
        ks_lanes[2*KD_BLK_W+KD_BLK_W/2+:KD_BLK_W/2]
      };
    end
  end
endfunction

// payload bytes of a word, bit 39 = byte 0
function [KD_WORD_BYTES-1:0] kd_sec_pay_mask;
  input [KD_RIDX_W-1:0] rw;
  begin
    if (rw == 7'd0) kd_sec_pay_mask = {16'h0000, {24{1'b1}}};
    else if (rw <= 7'd94) kd_sec_pay_mask = {40{1'b1}};
    else if (rw == 7'd95) kd_sec_pay_mask = {{24{1'b1}}, 16'h0000};
    else kd_sec_pay_mask = 40'h0;
  end
endfunction

// AES lanes that start a payload block in this word
// Even words start their blocks at byte 0, 16 and 32 on lanes 0-2, and
// word 0 of a row uses only lanes 1 and 2, which leaves lane 0 for J0.
// Odd words start at byte 8 and 24 on lanes 0 and 1.
function [KD_AES_LANES-1:0] kd_sec_lanes;
  input [KD_RIDX_W-1:0] rw;
  begin
    if (rw == 7'd0) kd_sec_lanes = 3'b110;
    else if (rw <= 7'd94) kd_sec_lanes = rw[0] ? 3'b011 : 3'b111;
    else if (rw == 7'd95) kd_sec_lanes = 3'b001;
    else kd_sec_lanes = 3'b000;
  end
endfunction

// ODU-LCK bytes of a word; row 1 keeps its frame and OTU overhead
function [KD_WORD_BYTES-1:0] kd_sec_lck_mask;
  input [1:0] row;
  input [KD_RIDX_W-1:0] rw;
  begin
    if (rw == 7'd0) kd_sec_lck_mask = (row == 2'd0) ? {14'h0000, {26{1'b1}}} : {40{1'b1}};
    else kd_sec_lck_mask = kd_sec_pay_mask(rw);
  end
endfunction

// security overhead bytes carried by a word, bit 39 = byte 0
function [KD_WORD_BYTES-1:0] kd_sec_soh_mask;
  input [KD_WIDX_W-1:0] word_index;
  begin
    case (word_index)
      9'd102:  kd_sec_soh_mask = {2'b11, 38'h0};
      9'd204:  kd_sec_soh_mask = {12'h000, 2'b11, 26'h0};
      9'd306:  kd_sec_soh_mask = {8'h00, 6'b111111, 26'h0};
      default: kd_sec_soh_mask = 40'h0;
    endcase
  end
endfunction

// place the 10 overhead bytes of a frame at their positions in a word
function [KD_WORD_W-1:0] kd_sec_soh_place;
  input [KD_WIDX_W-1:0] word_index;
  input [8*KD_SOH_BYTES-1:0] soh_bytes;
  begin
    case (word_index)
      9'd102:  kd_sec_soh_place = {soh_bytes[79:64], 304'h0};
      9'd204:  kd_sec_soh_place = {96'h0, soh_bytes[63:48], 208'h0};
      9'd306:  kd_sec_soh_place = {64'h0, soh_bytes[47:0], 208'h0};
      default: kd_sec_soh_place = 320'h0;
    endcase
  end
endfunction

// expand a byte mask to a bit mask
function [KD_WORD_W-1:0] kd_sec_bits;
  input [KD_WORD_BYTES-1:0] bytes;
  integer i;
  begin
    for (i = 0; i < 40; i = i + 1) kd_sec_bits[8*i+:8] = {8{bytes[i]}};
  end
endfunction

// Counter plus one with the two halves added side by side. The carry
// chain of a single 64-bit add does not fit the clock after a select.
function [KD_CTR_W-1:0] kd_sec_inc64;
  input [KD_CTR_W-1:0] value;
  begin
    kd_sec_inc64[31:0]  = value[31:0] + 32'd1;
    kd_sec_inc64[63:32] = (&value[31:0]) ? value[63:32] + 32'd1 : value[63:32];
  end
endfunction

// Counter compare, a above b, with the halves compared side by side
function kd_sec_above64;
  input [KD_CTR_W-1:0] a;
  input [KD_CTR_W-1:0] b;
  begin
    kd_sec_above64 = (a[63:32] > b[63:32]) || (a[63:32] == b[63:32] && a[31:0] > b[31:0]);
  end
endfunction
