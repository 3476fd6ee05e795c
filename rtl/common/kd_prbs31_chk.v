// Self-synchronizing PRBS-31 checker, 16 bits a step, bit 15 first.
// Each received bit is predicted from the 31 received before it, so the
// check needs no bit alignment; one line error shows as three errors.
module kd_prbs31_chk (
    clk,
    rst_n,
    step,
    word,
    err_bits,
    err_valid
);

  `include "kd_frame.vh"

  input wire clk;
  input wire rst_n;
  input wire step;
  input wire [KD_LANE_W-1:0] word;
  output reg [4:0] err_bits;
  output reg err_valid;

  reg     [30:0] hist_q;
  reg     [30:0] hist_next;
  reg     [ 4:0] count_next;
  reg     [ 5:0] fill_q;
  integer        bit_idx;

  always @* begin
    hist_next  = hist_q;
    count_next = 5'd0;
    for (bit_idx = KD_LANE_W - 1; bit_idx >= 0; bit_idx = bit_idx - 1) begin
      if (word[bit_idx] != (hist_next[30] ^ hist_next[27])) begin
        count_next = count_next + 5'd1;
      end
      hist_next = {hist_next[29:0], word[bit_idx]};
    end
  end

  // no verdict until 31 bits of history have arrived
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q    <= 31'd0;
      fill_q    <= 6'd0;
      err_bits  <= 5'd0;
      err_valid <= 1'b0;
    end else if (step) begin
      hist_q    <= hist_next;
      fill_q    <= (fill_q < 6'd32) ? fill_q + 6'd16 : fill_q;
      err_bits  <= (fill_q >= 6'd32) ? count_next : 5'd0;
      err_valid <= (fill_q >= 6'd32);
    end else begin
      err_valid <= 1'b0;
    end
  end

endmodule
