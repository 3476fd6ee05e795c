// PRBS-31 generator, x^31 + x^28 + 1, 16 bits a step, bit 15 first
module kd_prbs31_gen (
    clk,
    rst_n,
    step,
    word
);

  `include "kd_frame.vh"

  input wire clk;
  input wire rst_n;
  input wire step;
  output wire [KD_LANE_W-1:0] word;

  localparam [30:0] SEED = 31'h7FFF_FFFF;

  reg     [         30:0] state_q;
  reg     [         30:0] state_next;
  reg     [KD_LANE_W-1:0] word_next;
  integer                 bit_idx;

  // state_q[0] is the newest bit
  always @* begin
    state_next = state_q;
    for (bit_idx = KD_LANE_W - 1; bit_idx >= 0; bit_idx = bit_idx - 1) begin
      word_next[bit_idx] = state_next[30] ^ state_next[27];
      state_next = {state_next[29:0], word_next[bit_idx]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEED;
    end else if (step) begin
      state_q <= state_next;
    end
  end

  assign word = word_next;

endmodule
