// Extended Hamming SECDED decoder matching kd_secded_enc. A single error
// in data or check bits is corrected; a double error is flagged and the
// data leaves as stored.
module kd_secded_dec #(
    parameter DATA_W  = 16,
    parameter CHECK_W = 6
) (
    input  wire [DATA_W+CHECK_W-1:0] code,
    output reg  [        DATA_W-1:0] data,
    output reg                       err_single,
    output reg                       err_double
);

  localparam HAM_W = CHECK_W - 1;

  wire    [DATA_W-1:0] data_raw = code[DATA_W-1:0];
  wire    [ HAM_W-1:0] ham_raw = code[DATA_W+HAM_W-1:DATA_W];

  // check bits recomputed from the data as read, overall parity unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [DATA_W+CHECK_W-1:0] recode;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_recode (
      .data(data_raw),
      .code(recode)
  );

  wire    [HAM_W-1:0] syndrome = ham_raw ^ recode[DATA_W+HAM_W-1:DATA_W];
  wire                parity_fail = ^code;
  integer             pos;
  integer             bit_idx;

  always @* begin
    // correct the data bit whose position the syndrome names
    data = data_raw;
    pos  = 3;
    for (bit_idx = 0; bit_idx < DATA_W; bit_idx = bit_idx + 1) begin
      while ((pos & (pos - 1)) == 0) begin
        pos = pos + 1;
      end
      if (parity_fail && (syndrome == pos[HAM_W-1:0])) begin
        data[bit_idx] = ~data_raw[bit_idx];
      end
      pos = pos + 1;
    end

    err_single = parity_fail;
    err_double = !parity_fail && (syndrome != {HAM_W{1'b0}});
  end

endmodule
