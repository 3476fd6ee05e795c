// RS(255,239) encoder for the 16 interleaved codewords of a row. Every codeword
// has its own parity register, which takes the 1 to 3 symbols of that codeword in
// each data word and restarts at the first word of a row. The word then waits one
// stage so that its own symbols are in the remainder, and the parity area of words
// 95 to 101 is overwritten from the remainder as the word leaves.
module kd_fenc (
    clk,
    rst_n,
    inj_fec_sym,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_fec.vh"

  input wire clk;
  input wire rst_n;
  input wire inj_fec_sym;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;

  localparam SYM_W = 8;
  localparam CW = KD_RS_CW_PER_ROW;
  localparam PAR = KD_RS_PARITY;
  localparam REM_W = PAR * SYM_W;
  localparam PAR_START = KD_RS_K * KD_RS_CW_PER_ROW;

  // row word from the frame word index
  wire [KD_WIDX_W-1:0] in_widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [KD_RIDX_W-1:0] in_rword = kd_row_word(in_widx);

  // row position of the incoming word, and the symbol counts of a low (0-7) and
  // a high (8-15) codeword in it
  wire                 in_first = (in_rword == 0);
  wire                 in_data_word = (in_rword <= KD_PAY_LAST_WORD[KD_RIDX_W-1:0]);
  wire                 in_last_data = (in_rword == KD_PAY_LAST_WORD[KD_RIDX_W-1:0]);
  reg  [          1:0] in_count_low;
  reg  [          1:0] in_count_high;

  always @* begin
    if (!in_data_word) begin
      in_count_low  = 2'd0;
      in_count_high = 2'd0;
    end else if (in_rword[0]) begin
      in_count_low  = in_last_data ? 2'd1 : 2'd2;
      in_count_high = in_last_data ? 2'd2 : 2'd3;
    end else begin
      in_count_low  = 2'd3;
      in_count_high = 2'd2;
    end
  end

  // input stage
  reg                 fenc_valid_s1;
  reg [KD_WORD_W-1:0] fenc_data_s1;
  reg [  KD_SB_W-1:0] fenc_sb_s1;
  reg [KD_RIDX_W-1:0] fenc_rword_s1;
  reg                 fenc_first_s1;
  reg [          1:0] fenc_count_low_s1;
  reg [          1:0] fenc_count_high_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenc_valid_s1 <= 1'b0;
    end else begin
      fenc_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    fenc_data_s1       <= in_data;
    fenc_sb_s1         <= in_sb;
    fenc_rword_s1      <= in_rword;
    fenc_first_s1      <= in_first;
    fenc_count_low_s1  <= in_count_low;
    fenc_count_high_s1 <= in_count_high;
  end

  // generator coefficient of x^n, zero below x^0
  function [SYM_W-1:0] gen_at;
    input integer n;
    begin
      if (n < 0) begin
        gen_at = {SYM_W{1'b0}};
      end else begin
        gen_at = KD_FEC_GEN[SYM_W*n+:SYM_W];
      end
    end
  endfunction

  localparam [SYM_W-1:0] G15 = gen_at(PAR - 1);
  localparam [SYM_W-1:0] G14_G15_SQ = gen_at(PAR - 2) ^ kd_gf_mul(G15, G15);

  // parity registers, one per codeword, x^15 term in the top byte
  reg [REM_W-1:0] fenc_rem[0:CW-1];

  // Up to three division steps by g(x) are solved ahead as one layer of constant
  // multiplies. With a(j) = u(j) + r(15-j) (lead0 to lead2) the feedback of step j
  // is a(0), a(1) + g15 a(0) and a(2) + g15 a(1) + (g14 + g15^2) a(0), so the chain
  // of three dependent multiplies never appears, and the symbol count picks a result.
  genvar cw_gen;
  genvar byte_gen;
  generate
    for (cw_gen = 0; cw_gen < CW; cw_gen = cw_gen + 1) begin : g_cw
      // symbols of this codeword in a word, highest degree first
      localparam FIRST_EVEN = kd_cw_first(cw_gen, 0);
      localparam COUNT_EVEN = kd_cw_count(cw_gen, 0);
      localparam FIRST_ODD = kd_cw_first(cw_gen, 1);
      localparam COUNT_ODD = kd_cw_count(cw_gen, 1);

      wire [1:0] sym_count = (cw_gen < 8) ? fenc_count_low_s1 : fenc_count_high_s1;

      // Every codeword has its own copy of the row start and odd word flags to
      // keep their fan-out low. The keep attribute stops synthesis from merging them.
      (* keep *)
      reg        first_s1;
      (* keep *)
      reg        odd_s1;

      always @(posedge clk) begin
        first_s1 <= in_first;
        odd_s1   <= in_rword[0];
      end

      reg     [3*SYM_W-1:0] syms;
      integer               slot;
      integer               even_byte;
      integer               odd_byte;

      always @* begin
        for (slot = 0; slot < 3; slot = slot + 1) begin
          even_byte = FIRST_EVEN + 16 * slot;
          odd_byte  = FIRST_ODD + 16 * slot;
          if (slot >= COUNT_ODD) begin
            syms[SYM_W*slot+:SYM_W] = fenc_data_s1[KD_WORD_W-SYM_W*even_byte-1-:SYM_W];
          end else if (slot >= COUNT_EVEN) begin
            syms[SYM_W*slot+:SYM_W] = fenc_data_s1[KD_WORD_W-SYM_W*odd_byte-1-:SYM_W];
          end else begin
            syms[SYM_W*slot+:SYM_W] = odd_s1 ?
                fenc_data_s1[KD_WORD_W-SYM_W*odd_byte-1-:SYM_W] :
                fenc_data_s1[KD_WORD_W-SYM_W*even_byte-1-:SYM_W];
          end
        end
      end

      wire [REM_W-1:0] base = first_s1 ? {REM_W{1'b0}} : fenc_rem[cw_gen];
      wire [SYM_W-1:0] lead0 = syms[0+:SYM_W] ^ base[REM_W-1-:SYM_W];
      wire [SYM_W-1:0] lead1 = syms[SYM_W+:SYM_W] ^ base[REM_W-SYM_W-1-:SYM_W];
      wire [SYM_W-1:0] lead2 = syms[2*SYM_W+:SYM_W] ^ base[REM_W-2*SYM_W-1-:SYM_W];
      wire [REM_W-1:0] shift1 = base << SYM_W;
      wire [REM_W-1:0] shift2 = base << (2 * SYM_W);
      wire [REM_W-1:0] shift3 = base << (3 * SYM_W);
      wire [REM_W-1:0] rem1;
      wire [REM_W-1:0] rem2;
      wire [REM_W-1:0] rem3;

      for (byte_gen = 0; byte_gen < PAR; byte_gen = byte_gen + 1) begin : g_byte
        localparam [SYM_W-1:0] K_ONE = gen_at(byte_gen);
        localparam [SYM_W-1:0] K_TWO = gen_at(byte_gen - 1) ^ kd_gf_mul(K_ONE, G15);
        localparam [SYM_W-1:0] K_THREE_MID = kd_gf_mul(gen_at(byte_gen - 1), G15);
        localparam [SYM_W-1:0] K_THREE_TOP = kd_gf_mul(K_ONE, G14_G15_SQ);
        localparam [SYM_W-1:0] K_THREE = gen_at(byte_gen - 2) ^ K_THREE_MID ^ K_THREE_TOP;

        wire [SYM_W-1:0] lead0_one = kd_gf_mul(lead0, K_ONE);
        wire [SYM_W-1:0] lead0_two = kd_gf_mul(lead0, K_TWO);
        wire [SYM_W-1:0] lead0_three = kd_gf_mul(lead0, K_THREE);
        wire [SYM_W-1:0] lead1_one = kd_gf_mul(lead1, K_ONE);
        wire [SYM_W-1:0] lead1_two = kd_gf_mul(lead1, K_TWO);
        wire [SYM_W-1:0] lead2_one = kd_gf_mul(lead2, K_ONE);

        assign rem1[SYM_W*byte_gen+:SYM_W] = shift1[SYM_W*byte_gen+:SYM_W] ^ lead0_one;
        assign rem2[SYM_W*byte_gen+:SYM_W] = shift2[SYM_W*byte_gen+:SYM_W] ^ lead0_two ^ lead1_one;
        assign rem3[SYM_W*byte_gen+:SYM_W] = shift3[SYM_W*byte_gen+:SYM_W] ^ lead0_three ^
            lead1_two ^ lead2_one;
      end

      reg [REM_W-1:0] rem_next;

      always @* begin
        case (sym_count)
          2'd0: rem_next = base;
          2'd1: rem_next = rem1;
          2'd2: rem_next = rem2;
          default: rem_next = rem3;
        endcase
      end

      always @(posedge clk) begin
        if (fenc_valid_s1) begin
          fenc_rem[cw_gen] <= rem_next;
        end
      end
    end
  endgenerate

  // hold stage, its own symbols now in the remainder
  reg                 fenc_valid_s2;
  reg [KD_WORD_W-1:0] fenc_data_s2;
  reg [  KD_SB_W-1:0] fenc_sb_s2;
  reg [KD_RIDX_W-1:0] fenc_rword_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenc_valid_s2 <= 1'b0;
    end else begin
      fenc_valid_s2 <= fenc_valid_s1;
    end
  end

  always @(posedge clk) begin
    fenc_data_s2  <= fenc_data_s1;
    fenc_sb_s2    <= fenc_sb_s1;
    fenc_rword_s2 <= fenc_rword_s1;
  end

  // Parity goes out as zero until a row start has been seen, so the partial row
  // after reset carries no unknown remainder.
  reg fenc_rem_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenc_rem_known <= 1'b0;
    end else if (fenc_valid_s1 && fenc_first_s1) begin
      fenc_rem_known <= 1'b1;
    end
  end

  // parity insertion
  reg     [KD_WORD_W-1:0] fenc_word_s2;
  integer                 byte_idx;
  integer                 row_byte;
  integer                 word_num;

  always @* begin
    fenc_word_s2 = fenc_data_s2;
    row_byte = 0;
    for (word_num = KD_PAR_FIRST_WORD; word_num < KD_ROW_WORDS; word_num = word_num + 1) begin
      for (byte_idx = 0; byte_idx < KD_WORD_BYTES; byte_idx = byte_idx + 1) begin
        row_byte = KD_WORD_BYTES * word_num + byte_idx;
        if ({25'd0, fenc_rword_s2} == word_num && row_byte >= PAR_START) begin
          fenc_word_s2[KD_WORD_W-SYM_W*byte_idx-1-:SYM_W] =
              fenc_rem[row_byte%CW][REM_W-SYM_W*((row_byte-PAR_START)/CW)-1-:SYM_W] &
              {SYM_W{fenc_rem_known}};
        end
      end
    end
  end

  // output, with the symbol error insertion
  reg fenc_inj_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenc_inj_pend <= 1'b0;
      out_valid     <= 1'b0;
    end else begin
      out_valid <= fenc_valid_s2;
      if (fenc_valid_s2) begin
        fenc_inj_pend <= 1'b0;
      end
      if (inj_fec_sym) begin
        fenc_inj_pend <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    out_data <= fenc_word_s2;
    if (fenc_valid_s2 && fenc_inj_pend) begin
      out_data[KD_WORD_W-1-:SYM_W] <= ~fenc_word_s2[KD_WORD_W-1-:SYM_W];
    end
    out_sb <= fenc_sb_s2;
  end

endmodule
