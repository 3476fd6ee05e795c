// FCS-32 of RFC 1662, one byte a step, least significant bit first
module kd_kex_fcs (
    input  wire [31:0] fcs_in,
    input  wire [ 7:0] data,
    output wire [31:0] fcs_out
);

  `include "kd_kex.vh"

  reg     [31:0] crc;
  integer        index;

  always @(*) begin
    crc = fcs_in;
    for (index = 0; index < 8; index = index + 1) begin
      if (crc[0] ^ data[index]) begin
        crc = (crc >> 1) ^ KD_KEX_FCS_POLY;
      end else begin
        crc = crc >> 1;
      end
    end
  end

  assign fcs_out = crc;

endmodule
