// Chien search and Forney on the 40 bytes of each word read from the row buffer.
// Every codeword keeps its locator and evaluator scaled to the position of its
// first symbol in the current word, loaded in the cycle the row's first word is
// read, and each byte lane evaluates the codeword and offset that its byte holds. A root gives the error value X^-16 omega(X^-1) /
// lambda_odd(X^-1) three cycles after the read data, in decodable codewords only.
module kd_fdec_corr (
    clk,
    rst_n,
    rd_valid,
    rd_load,
    pend_lam,
    pend_omega,
    pend_good,
    err_s3,
    hit_s3,
    bad_s3
);

  `include "kd_frame.vh"
  `include "kd_fec.vh"

  localparam SYM_W = 8;
  localparam T = 8;
  localparam CW = KD_RS_CW_PER_ROW;
  localparam LAM_W = (T + 1) * SYM_W;
  localparam OMEGA_W = T * SYM_W;
  localparam BYTES = KD_WORD_BYTES;
  localparam OMEGA_SHIFT = 2 * T;
  localparam LAST_WORD = KD_ROW_WORDS - 1;

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire rd_load;
  input wire [CW*LAM_W-1:0] pend_lam;
  input wire [CW*OMEGA_W-1:0] pend_omega;
  input wire [CW-1:0] pend_good;
  output reg [KD_WORD_W-1:0] err_s3;
  output reg [BYTES-1:0] hit_s3;
  output reg [BYTES-1:0] bad_s3;

  // row position of the word in the first stage
  reg                  corr_active;
  reg  [KD_RIDX_W-1:0] corr_rword;

  wire                 word_odd = corr_rword[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_active <= 1'b0;
      corr_rword  <= {KD_RIDX_W{1'b0}};
    end else if (rd_load) begin
      corr_active <= 1'b1;
      corr_rword  <= {KD_RIDX_W{1'b0}};
    end else if (rd_valid) begin
      corr_active <= corr_active && (corr_rword != LAST_WORD[KD_RIDX_W-1:0]);
      corr_rword  <= corr_rword + 1'b1;
    end
  end

  // per-codeword state, loaded as the first word of a row is read and then
  // stepped by the symbols each word holds
  wire [CW*LAM_W-1:0] src_lam;
  wire [CW*OMEGA_W-1:0] src_omega;
  wire [CW-1:0] src_good;

  genvar cw_gen;
  generate
    for (cw_gen = 0; cw_gen < CW; cw_gen = cw_gen + 1) begin : g_cw
      localparam COUNT_EVEN = kd_cw_count(cw_gen, 0);
      localparam COUNT_ODD = kd_cw_count(cw_gen, 1);

      reg     [  LAM_W-1:0] lam_reg;
      reg     [OMEGA_W-1:0] omega_reg;
      reg                   good_reg;
      reg     [  LAM_W-1:0] lam_step;
      reg     [OMEGA_W-1:0] omega_step;
      integer               coef;

      assign src_lam[LAM_W*cw_gen+:LAM_W]       = lam_reg;
      assign src_omega[OMEGA_W*cw_gen+:OMEGA_W] = omega_reg;
      assign src_good[cw_gen]                   = good_reg;

      always @* begin
        for (coef = 0; coef <= T; coef = coef + 1) begin
          lam_step[SYM_W*coef+:SYM_W] = word_odd ?
              kd_gf_mulc(lam_reg[SYM_W*coef+:SYM_W], coef * COUNT_ODD) :
              kd_gf_mulc(lam_reg[SYM_W*coef+:SYM_W], coef * COUNT_EVEN);
        end
        for (coef = 0; coef < T; coef = coef + 1) begin
          omega_step[SYM_W*coef+:SYM_W] = word_odd ?
              kd_gf_mulc(omega_reg[SYM_W*coef+:SYM_W], (coef + OMEGA_SHIFT) * COUNT_ODD) :
              kd_gf_mulc(omega_reg[SYM_W*coef+:SYM_W], (coef + OMEGA_SHIFT) * COUNT_EVEN);
        end
      end

      always @(posedge clk) begin
        if (rd_load) begin
          lam_reg   <= pend_lam[LAM_W*cw_gen+:LAM_W];
          omega_reg <= pend_omega[OMEGA_W*cw_gen+:OMEGA_W];
          good_reg  <= pend_good[cw_gen];
        end else if (rd_valid) begin
          lam_reg   <= lam_step;
          omega_reg <= omega_step;
        end
      end
    end
  endgenerate

  // byte lanes: codeword and symbol offset of byte j
  reg [BYTES*SYM_W-1:0] even_s2;
  reg [BYTES*SYM_W-1:0] odd_s2;
  reg [BYTES*SYM_W-1:0] omega_s2;
  reg [      BYTES-1:0] good_s2;
  reg [      BYTES-1:0] active_s2;

  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < BYTES; lane_gen = lane_gen + 1) begin : g_lane
      localparam CW_EVEN = lane_gen % 16;
      localparam CW_ODD = (lane_gen + 8) % 16;
      localparam OFFSET = lane_gen / 16;

      wire    [  LAM_W-1:0] lam = word_odd ? src_lam[LAM_W*CW_ODD+:LAM_W] :
          src_lam[LAM_W*CW_EVEN+:LAM_W];
      wire    [OMEGA_W-1:0] omega = word_odd ? src_omega[OMEGA_W*CW_ODD+:OMEGA_W] :
          src_omega[OMEGA_W*CW_EVEN+:OMEGA_W];
      wire good = word_odd ? src_good[CW_ODD] : src_good[CW_EVEN];
      reg [SYM_W-1:0] even_sum;
      reg [SYM_W-1:0] odd_sum;
      reg [SYM_W-1:0] omega_sum;
      integer term;

      always @* begin
        even_sum  = {SYM_W{1'b0}};
        odd_sum   = {SYM_W{1'b0}};
        omega_sum = {SYM_W{1'b0}};
        for (term = 0; term <= T; term = term + 1) begin
          if (term % 2 == 0) begin
            even_sum = even_sum ^ kd_gf_mulc(lam[SYM_W*term+:SYM_W], term * OFFSET);
          end else begin
            odd_sum = odd_sum ^ kd_gf_mulc(lam[SYM_W*term+:SYM_W], term * OFFSET);
          end
        end
        for (term = 0; term < T; term = term + 1) begin
          omega_sum = omega_sum ^
              kd_gf_mulc(omega[SYM_W*term+:SYM_W], (term + OMEGA_SHIFT) * OFFSET);
        end
      end

      always @(posedge clk) begin
        even_s2[SYM_W*lane_gen+:SYM_W]  <= even_sum;
        odd_s2[SYM_W*lane_gen+:SYM_W]   <= odd_sum;
        omega_s2[SYM_W*lane_gen+:SYM_W] <= omega_sum;
        good_s2[lane_gen]               <= good;
        active_s2[lane_gen]             <= corr_active;
      end
    end
  endgenerate

  // root test and the inverse of lambda_odd
  reg [BYTES*SYM_W-1:0] inv_s3;
  reg [BYTES*SYM_W-1:0] omega_s3;
  reg [      BYTES-1:0] root_s3;
  reg [      BYTES-1:0] good_s3;
  reg [      BYTES-1:0] active_s3;

  genvar byte_gen;
  generate
    for (byte_gen = 0; byte_gen < BYTES; byte_gen = byte_gen + 1) begin : g_inv
      always @(posedge clk) begin
        inv_s3[SYM_W*byte_gen+:SYM_W] <= kd_gf_inv(odd_s2[SYM_W*byte_gen+:SYM_W]);
        root_s3[byte_gen] <= (even_s2[SYM_W*byte_gen+:SYM_W] == odd_s2[SYM_W*byte_gen+:SYM_W]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    omega_s3  <= omega_s2;
    good_s3   <= good_s2;
    active_s3 <= active_s2;
  end

  // error values, byte 0 of the word in the top bits
  integer lane;

  always @* begin
    for (lane = 0; lane < BYTES; lane = lane + 1) begin
      hit_s3[BYTES-1-lane] = active_s3[lane] && good_s3[lane] && root_s3[lane];
      bad_s3[BYTES-1-lane] = active_s3[lane] && !good_s3[lane];
      err_s3[KD_WORD_W-SYM_W*lane-1-:SYM_W] = hit_s3[BYTES-1-lane] ?
          kd_gf_mul(omega_s3[SYM_W*lane+:SYM_W], inv_s3[SYM_W*lane+:SYM_W]) : {SYM_W{1'b0}};
    end
  end

endmodule
