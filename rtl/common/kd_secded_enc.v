// Extended Hamming SECDED encoder. Check bits sit above the data bits:
// code = {overall parity, Hamming checks, data}.
module kd_secded_enc #(
    parameter DATA_W  = 16,
    parameter CHECK_W = 6
) (
    input  wire [        DATA_W-1:0] data,
    output wire [DATA_W+CHECK_W-1:0] code
);

  localparam HAM_W = CHECK_W - 1;

  reg     [HAM_W-1:0] ham;
  reg                 overall;
  integer             pos;
  integer             bit_idx;
  integer             chk;

  // data bit j takes the j-th Hamming position that is not a power of two
  always @* begin
    ham = {HAM_W{1'b0}};
    pos = 3;
    for (bit_idx = 0; bit_idx < DATA_W; bit_idx = bit_idx + 1) begin
      while ((pos & (pos - 1)) == 0) begin
        pos = pos + 1;
      end
      for (chk = 0; chk < HAM_W; chk = chk + 1) begin
        if (pos[chk]) begin
          ham[chk] = ham[chk] ^ data[bit_idx];
        end
      end
      pos = pos + 1;
    end
    overall = (^data) ^ (^ham);
  end

  assign code = {overall, ham, data};

endmodule
