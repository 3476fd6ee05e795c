// One AES encryption round, combinational
module kd_aes_round #(
    parameter LAST = 0
) (
    state_in,
    round_key,
    state_out
);

  `include "kd_sec.vh"

  input wire [KD_BLK_W-1:0] state_in;
  input wire [KD_BLK_W-1:0] round_key;
  output wire [KD_BLK_W-1:0] state_out;

  wire [KD_BLK_W-1:0] sub_bytes;
  wire [KD_BLK_W-1:0] shift_rows;

  function automatic [7:0] xtime;
    input [7:0] value;
    begin
      xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
    end
  endfunction

  // substitution
  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin : g_sbox
      kd_aes_sbox u_sbox (
          .in_byte (state_in[127-8*byte_index-:8]),
          .out_byte(sub_bytes[127-8*byte_index-:8])
      );
    end
  endgenerate

  // row r of column c comes from column c + r
  genvar col;
  genvar row;
  generate
    for (col = 0; col < 4; col = col + 1) begin : g_shift_col
      for (row = 0; row < 4; row = row + 1) begin : g_shift_row
        assign shift_rows[127-8*(4*col+row)-:8] = sub_bytes[127-8*(4*((col+row)%4)+row)-:8];
      end
    end
  endgenerate

  // column mixing, left out in the last round
  generate
    if (LAST != 0) begin : g_last
      assign state_out = shift_rows ^ round_key;
    end else begin : g_middle
      wire [KD_BLK_W-1:0] mix_columns;
      for (col = 0; col < 4; col = col + 1) begin : g_mix
        wire [7:0] b0 = shift_rows[127-32*col-:8];
        wire [7:0] b1 = shift_rows[119-32*col-:8];
        wire [7:0] b2 = shift_rows[111-32*col-:8];
        wire [7:0] b3 = shift_rows[103-32*col-:8];
        assign mix_columns[127-32*col-:8] = xtime(b0) ^ xtime(b1) ^ b1 ^ b2 ^ b3;
        assign mix_columns[119-32*col-:8] = b0 ^ xtime(b1) ^ xtime(b2) ^ b2 ^ b3;
        assign mix_columns[111-32*col-:8] = b0 ^ b1 ^ xtime(b2) ^ xtime(b3) ^ b3;
        assign mix_columns[103-32*col-:8] = xtime(b0) ^ b0 ^ b1 ^ b2 ^ xtime(b3);
      end
      assign state_out = mix_columns ^ round_key;
    end
  endgenerate

endmodule
