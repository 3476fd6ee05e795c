// RS(255,239) decoder for the 16 interleaved codewords of every row. Syndromes are
// taken as a row arrives, three riBM solvers share the 16 codewords (6, 5 and 5)
// during the next row, and a root count decides each codeword before its first
// byte leaves. Everything but the output pipeline advances on in_valid, so words
// leave the SECDED row buffer exactly 204 valid words after they enter.
module kd_fdec (
    clk,
    rst_n,
    cfg_corr_en,
    inj_ecc_single,
    inj_ecc_double,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    ev_corr_sym,
    ev_uncorr_cw,
    ev_ecc_corr,
    ev_ecc_uncorr
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_fec.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_corr_en;
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  // the incoming mask field is replaced by our own
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KD_SB_W-1:0] in_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  output reg [7:0] ev_corr_sym;
  output reg [3:0] ev_uncorr_cw;
  output reg ev_ecc_corr;
  output reg ev_ecc_uncorr;

  localparam SYM_W = 8;
  localparam T = 8;
  localparam CW = KD_RS_CW_PER_ROW;
  localparam SET_W = KD_RS_PARITY * SYM_W;
  localparam LAM_W = (T + 1) * SYM_W;
  localparam OMEGA_W = T * SYM_W;
  localparam K_W = 6;
  localparam LAST_WORD = KD_ROW_WORDS - 1;

  // Solver A takes codewords 0-5, B 6-10 and C 11-15, one per 16-step slot.
  // A row's last decision lands 102 steps after its last word, so its first word
  // is read back on the next step, 204 steps after it was written.
  localparam SOLVERS = 3;
  localparam SLOTS = 6;
  localparam ITER = 2 * T;
  localparam CW_B = 6;
  localparam CW_C = 11;
  localparam BUF_DELAY = 204;

  // row buffer, five data groups and the sideband less its mask, each SECDED
  localparam GROUPS = KD_WORD_W / 64;
  localparam CODE_W = 72;
  localparam SB_KEEP_W = KD_SB_BAD_LSB;
  localparam SB_CODE_W = SB_KEEP_W + 8;
  localparam RAM_W = GROUPS * CODE_W + SB_CODE_W;
  localparam RAM_DEPTH = 256;
  localparam ADDR_W = 8;

  // input stage
  wire [KD_WIDX_W-1:0] in_widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [KD_RIDX_W-1:0] in_rword = kd_row_word(in_widx);

  reg                  fdec_valid_s1;
  reg  [KD_WORD_W-1:0] fdec_data_s1;
  reg  [SB_KEEP_W-1:0] fdec_sb_s1;
  reg  [KD_RIDX_W-1:0] fdec_rword_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_valid_s1 <= 1'b0;
    end else begin
      fdec_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    fdec_data_s1  <= in_data;
    fdec_sb_s1    <= in_sb[SB_KEEP_W-1:0];
    fdec_rword_s1 <= in_rword;
  end

  wire step = fdec_valid_s1;

  // row tracking, a row counts only when words 0 to 101 came in order
  reg [KD_RIDX_W-1:0] fdec_prev_rword;
  reg fdec_row_ok;
  wire row_first = (fdec_rword_s1 == 0);
  wire row_seq = row_first || (fdec_row_ok && (fdec_rword_s1 == fdec_prev_rword + 1'b1));
  wire row_done = step && row_seq && (fdec_rword_s1 == LAST_WORD[KD_RIDX_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_prev_rword <= {KD_RIDX_W{1'b0}};
      fdec_row_ok     <= 1'b0;
    end else if (step) begin
      fdec_prev_rword <= fdec_rword_s1;
      fdec_row_ok     <= row_seq;
    end
  end

  // solver schedule
  reg        fdec_bm_run;
  reg  [3:0] fdec_bm_iter;
  reg  [2:0] fdec_bm_slot;

  wire       bm_last = step && fdec_bm_run && (fdec_bm_iter == ITER - 1);
  wire       bm_slot_last = (fdec_bm_slot == SLOTS - 1);
  wire       bm_load = row_done || bm_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_bm_run  <= 1'b0;
      fdec_bm_iter <= 4'd0;
      fdec_bm_slot <= 3'd0;
    end else if (step) begin
      if (row_done) begin
        fdec_bm_run  <= 1'b1;
        fdec_bm_iter <= 4'd0;
        fdec_bm_slot <= 3'd0;
      end else if (fdec_bm_run) begin
        fdec_bm_iter <= fdec_bm_iter + 4'd1;
        if (bm_last) begin
          fdec_bm_slot <= fdec_bm_slot + 3'd1;
          if (bm_slot_last) begin
            fdec_bm_run <= 1'b0;
          end
        end
      end
    end
  end

  // syndromes, of which the solvers read three places
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CW*SET_W-1:0] synd_next;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_fdec_synd u_synd (
      .clk      (clk),
      .step     (step),
      .row_first(row_first),
      .row_odd  (fdec_rword_s1[0]),
      .row_done (row_done),
      .shift    (bm_last),
      .data     (fdec_data_s1),
      .synd_next(synd_next)
  );

  // solvers and their result registers
  wire [SOLVERS*SET_W-1:0] solver_synd;
  wire [SOLVERS*LAM_W-1:0] solver_lam;
  wire [SOLVERS*OMEGA_W-1:0] solver_omega;
  wire [SOLVERS*K_W-1:0] solver_k;
  reg [SOLVERS*LAM_W-1:0] fdec_done_lam;
  reg [SOLVERS*OMEGA_W-1:0] fdec_done_omega;
  reg [SOLVERS*K_W-1:0] fdec_done_k;

  // The hold register moves down a codeword per slot, so each solver loads its
  // next start state from a fixed place, on the row's last word or its own last
  // iteration. The loads after the last slot are never used.
  assign solver_synd[0+:SET_W]       = synd_next[0+:SET_W];
  assign solver_synd[SET_W+:SET_W]   = synd_next[SET_W*CW_B+:SET_W];
  assign solver_synd[2*SET_W+:SET_W] = synd_next[SET_W*CW_C+:SET_W];

  genvar solver_gen;
  generate
    for (solver_gen = 0; solver_gen < SOLVERS; solver_gen = solver_gen + 1) begin : g_solver
      wire solver_en = fdec_bm_run && (solver_gen == 0 || !bm_slot_last);

      kd_fdec_bm u_bm (
          .clk       (clk),
          .step      (step && solver_en),
          .load      (bm_load),
          .synd      (solver_synd[SET_W*solver_gen+:SET_W]),
          .lam_next  (solver_lam[LAM_W*solver_gen+:LAM_W]),
          .omega_next(solver_omega[OMEGA_W*solver_gen+:OMEGA_W]),
          .k_next    (solver_k[K_W*solver_gen+:K_W])
      );

      always @(posedge clk) begin
        if (bm_last && solver_en) begin
          fdec_done_lam[LAM_W*solver_gen+:LAM_W] <= solver_lam[LAM_W*solver_gen+:LAM_W];
          fdec_done_omega[OMEGA_W*solver_gen+:OMEGA_W] <= solver_omega[OMEGA_W*solver_gen+:OMEGA_W];
          fdec_done_k[K_W*solver_gen+:K_W] <= solver_k[K_W*solver_gen+:K_W];
        end
      end
    end
  endgenerate

  // check schedule, one 4-step window per finished solver
  reg fdec_chk_run;
  reg [3:0] fdec_chk_cnt;
  reg [2:0] fdec_chk_slot;

  wire [1:0] chk_solver = fdec_chk_cnt[3:2];
  wire [1:0] chk_sub = fdec_chk_cnt[1:0];
  wire chk_end = (fdec_chk_slot == SLOTS - 1) ? (fdec_chk_cnt == 4'd3) : (fdec_chk_cnt == 4'd11);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_chk_run  <= 1'b0;
      fdec_chk_cnt  <= 4'd0;
      fdec_chk_slot <= 3'd0;
    end else if (step) begin
      if (bm_last) begin
        fdec_chk_run  <= 1'b1;
        fdec_chk_cnt  <= 4'd0;
        fdec_chk_slot <= fdec_bm_slot;
      end else if (fdec_chk_run) begin
        fdec_chk_cnt <= fdec_chk_cnt + 4'd1;
        if (chk_end) begin
          fdec_chk_run <= 1'b0;
        end
      end
    end
  end

  // Solver A's locator is loaded as it is written, B's and C's on the last step
  // of the window before. The last slot loads a stale B, which is never used.
  wire chk_load_held = fdec_chk_run && (chk_sub == 2'd3) && !chk_solver[1];
  wire [LAM_W-1:0] chk_lam_held = chk_solver[0] ? fdec_done_lam[2*LAM_W+:LAM_W] :
      fdec_done_lam[LAM_W+:LAM_W];
  wire count_valid;
  wire [8:0] root_count;

  kd_fdec_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .load_fresh (bm_last),
      .lam_fresh  (solver_lam[0+:LAM_W]),
      .load_held  (chk_load_held),
      .lam_held   (chk_lam_held),
      .eval_en    (fdec_chk_run),
      .eval_sub   (chk_sub),
      .eval_last  (chk_sub == 2'd3),
      .count_valid(count_valid),
      .root_count (root_count)
  );

  // which solver and slot the count belongs to
  reg [1:0] fdec_dec_solver_s1;
  reg [2:0] fdec_dec_slot_s1;
  reg [1:0] fdec_dec_solver_s2;
  reg [2:0] fdec_dec_slot_s2;

  always @(posedge clk) begin
    if (step) begin
      fdec_dec_solver_s1 <= chk_solver;
      fdec_dec_slot_s1   <= fdec_chk_slot;
      fdec_dec_solver_s2 <= fdec_dec_solver_s1;
      fdec_dec_slot_s2   <= fdec_dec_slot_s1;
    end
  end

  // decision: register length at most 8, degree equal to it, as many roots
  reg [LAM_W-1:0] dec_lam;
  reg [OMEGA_W-1:0] dec_omega;
  reg [K_W-1:0] dec_k;

  always @* begin
    case (fdec_dec_solver_s2)
      2'd0: begin
        dec_lam   = fdec_done_lam[0+:LAM_W];
        dec_omega = fdec_done_omega[0+:OMEGA_W];
        dec_k     = fdec_done_k[0+:K_W];
      end
      2'd1: begin
        dec_lam   = fdec_done_lam[LAM_W+:LAM_W];
        dec_omega = fdec_done_omega[OMEGA_W+:OMEGA_W];
        dec_k     = fdec_done_k[K_W+:K_W];
      end
      default: begin
        dec_lam   = fdec_done_lam[2*LAM_W+:LAM_W];
        dec_omega = fdec_done_omega[2*OMEGA_W+:OMEGA_W];
        dec_k     = fdec_done_k[2*K_W+:K_W];
      end
    endcase
  end

  wire [K_W-1:0] dec_len = 6'd8 - {dec_k[K_W-1], dec_k[K_W-1:1]};
  reg [3:0] dec_degree;
  integer coef;

  always @* begin
    dec_degree = 4'd0;
    for (coef = 1; coef <= T; coef = coef + 1) begin
      if (dec_lam[SYM_W*coef+:SYM_W] != 0) begin
        dec_degree = coef[3:0];
      end
    end
  end

  wire dec_good = !dec_k[K_W-1] && ({2'b00, dec_degree} == dec_len) &&
      (root_count == {3'b000, dec_len});
  wire [3:0] dec_cw = (fdec_dec_solver_s2 == 2'd0) ? {1'b0, fdec_dec_slot_s2} :
      (fdec_dec_solver_s2 == 2'd1) ? CW_B[3:0] + {1'b0, fdec_dec_slot_s2} :
      CW_C[3:0] + {1'b0, fdec_dec_slot_s2};
  wire dec_en = step && count_valid;
  wire dec_row_end = dec_en && (fdec_dec_slot_s2 == SLOTS - 1);

  // decided codewords, scaled to the first symbol of the row (position 254)
  reg [CW*LAM_W-1:0] fdec_pend_lam;
  reg [CW*OMEGA_W-1:0] fdec_pend_omega;
  reg [CW-1:0] fdec_pend_good;
  reg [LAM_W-1:0] dec_lam_scaled;
  reg [OMEGA_W-1:0] dec_omega_scaled;

  always @* begin
    for (coef = 0; coef <= T; coef = coef + 1) begin
      dec_lam_scaled[SYM_W*coef+:SYM_W] = kd_gf_mulc(dec_lam[SYM_W*coef+:SYM_W], coef);
    end
    for (coef = 0; coef < T; coef = coef + 1) begin
      dec_omega_scaled[SYM_W*coef+:SYM_W] = kd_gf_mulc(dec_omega[SYM_W*coef+:SYM_W], coef + 2 * T);
    end
  end

  always @(posedge clk) begin
    if (dec_en) begin
      fdec_pend_lam[LAM_W*dec_cw+:LAM_W]       <= dec_lam_scaled;
      fdec_pend_omega[OMEGA_W*dec_cw+:OMEGA_W] <= dec_omega_scaled;
      fdec_pend_good[dec_cw]                   <= dec_good;
    end
  end

  // buffer write side, with the error insertion on group 0
  reg  [ADDR_W-1:0] fdec_wr_addr;
  reg  [ADDR_W-1:0] fdec_rd_addr;
  reg  [       7:0] fdec_fill;
  reg               fdec_inj_single;
  reg               fdec_inj_double;
  reg               fdec_row_ready;
  wire              buf_full = (fdec_fill == BUF_DELAY);
  wire              rd_step = step && buf_full;
  wire [ RAM_W-1:0] wr_code;

  genvar group_gen;
  generate
    for (group_gen = 0; group_gen < GROUPS; group_gen = group_gen + 1) begin : g_enc
      wire [CODE_W-1:0] code;

      kd_secded_enc #(
          .DATA_W (64),
          .CHECK_W(8)
      ) u_enc (
          .data(fdec_data_s1[KD_WORD_W-64*group_gen-1-:64]),
          .code(code)
      );

      if (group_gen == 0) begin : g_inj
        assign wr_code[0+:CODE_W] = code ^ {{(CODE_W - 2) {1'b0}},
                                             fdec_inj_double, fdec_inj_single || fdec_inj_double};
      end else begin : g_plain
        assign wr_code[CODE_W*group_gen+:CODE_W] = code;
      end
    end
  endgenerate

  // the padding bits of the sideband code are constant and not stored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W-1:0] sb_code_full;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_secded_enc #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_sb_enc (
      .data({{(64 - SB_KEEP_W) {1'b0}}, fdec_sb_s1[SB_KEEP_W-1:0]}),
      .code(sb_code_full)
  );

  assign wr_code[GROUPS*CODE_W+:SB_CODE_W] = {
    sb_code_full[CODE_W-1:64], sb_code_full[SB_KEEP_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_wr_addr    <= {ADDR_W{1'b0}};
      fdec_rd_addr    <= {ADDR_W{1'b0}};
      fdec_fill       <= 8'd0;
      fdec_inj_single <= 1'b0;
      fdec_inj_double <= 1'b0;
      fdec_row_ready  <= 1'b0;
    end else begin
      if (step) begin
        fdec_wr_addr    <= fdec_wr_addr + 1'b1;
        fdec_inj_single <= 1'b0;
        fdec_inj_double <= 1'b0;
        fdec_row_ready  <= dec_row_end;
        if (!buf_full) begin
          fdec_fill <= fdec_fill + 8'd1;
        end
      end
      if (rd_step) begin
        fdec_rd_addr <= fdec_rd_addr + 1'b1;
      end
      if (inj_ecc_single) begin
        fdec_inj_single <= 1'b1;
      end
      if (inj_ecc_double) begin
        fdec_inj_double <= 1'b1;
      end
    end
  end

  wire [RAM_W-1:0] rd_code;

  // Once full the buffer reads on every step, always 204 words behind the
  // write, so at most one write per bank waits for a free cycle and the write
  // buffer never overflows. The flag goes only to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire ram_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (RAM_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_en   (step),
      .wr_addr (fdec_wr_addr),
      .wr_data (wr_code),
      .rd_en   (rd_step),
      .rd_addr (fdec_rd_addr),
      .rd_data (rd_code),
      .overflow(ram_overflow)
  );

  // read side, data arrives one cycle after the read
  reg fdec_rd_valid_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_rd_valid_r1 <= 1'b0;
    end else begin
      fdec_rd_valid_r1 <= rd_step;
    end
  end

  wire [KD_WORD_W-1:0] rd_data;
  wire [   GROUPS-1:0] rd_single;
  wire [   GROUPS-1:0] rd_double;
  wire [KD_WORD_BYTES-1:0] rd_bad_bytes;

  generate
    for (group_gen = 0; group_gen < GROUPS; group_gen = group_gen + 1) begin : g_dec
      kd_secded_dec #(
          .DATA_W (64),
          .CHECK_W(8)
      ) u_dec (
          .code      (rd_code[CODE_W*group_gen+:CODE_W]),
          .data      (rd_data[KD_WORD_W-64*group_gen-1-:64]),
          .err_single(rd_single[group_gen]),
          .err_double(rd_double[group_gen])
      );

      assign rd_bad_bytes[KD_WORD_BYTES-8*group_gen-1-:8] = {8{rd_double[group_gen]}};
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [         63:0] rd_sb_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SB_KEEP_W-1:0] rd_sb;
  wire                 rd_sb_single;
  wire                 rd_sb_double;
  wire [SB_CODE_W-1:0] rd_sb_code = rd_code[GROUPS*CODE_W+:SB_CODE_W];

  kd_secded_dec #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_sb_dec (
      .code({
        rd_sb_code[SB_CODE_W-1:SB_KEEP_W], {(64 - SB_KEEP_W) {1'b0}}, rd_sb_code[SB_KEEP_W-1:0]
      }),
      .data(rd_sb_full),
      .err_single(rd_sb_single),
      .err_double(rd_sb_double)
  );

  assign rd_sb = rd_sb_full[SB_KEEP_W-1:0];

  // pipeline beside the corrector
  reg                     fdec_valid_r2;
  reg                     fdec_valid_r3;
  reg [    KD_WORD_W-1:0] fdec_data_r2;
  reg [    KD_WORD_W-1:0] fdec_data_r3;
  reg [    SB_KEEP_W-1:0] fdec_sb_r2;
  reg [    SB_KEEP_W-1:0] fdec_sb_r3;
  reg [KD_WORD_BYTES-1:0] fdec_ecc_bad_r2;
  reg [KD_WORD_BYTES-1:0] fdec_ecc_bad_r3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdec_valid_r2 <= 1'b0;
      fdec_valid_r3 <= 1'b0;
      ev_ecc_corr   <= 1'b0;
      ev_ecc_uncorr <= 1'b0;
    end else begin
      fdec_valid_r2 <= fdec_rd_valid_r1;
      fdec_valid_r3 <= fdec_valid_r2;
      ev_ecc_corr   <= fdec_rd_valid_r1 && ((|rd_single) || rd_sb_single);
      ev_ecc_uncorr <= fdec_rd_valid_r1 && ((|rd_double) || rd_sb_double);
    end
  end

  always @(posedge clk) begin
    fdec_data_r2    <= rd_data;
    fdec_sb_r2      <= rd_sb;
    fdec_ecc_bad_r2 <= rd_sb_double ? {KD_WORD_BYTES{1'b1}} : rd_bad_bytes;
    fdec_data_r3    <= fdec_data_r2;
    fdec_sb_r3      <= fdec_sb_r2;
    fdec_ecc_bad_r3 <= fdec_ecc_bad_r2;
  end

  wire [    KD_WORD_W-1:0] corr_err;
  wire [KD_WORD_BYTES-1:0] corr_hit;
  wire [KD_WORD_BYTES-1:0] corr_bad;

  kd_fdec_corr u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (fdec_rd_valid_r1),
      .rd_load   (rd_step && fdec_row_ready),
      .pend_lam  (fdec_pend_lam),
      .pend_omega(fdec_pend_omega),
      .pend_good (fdec_pend_good),
      .err_s3    (corr_err),
      .hit_s3    (corr_hit),
      .bad_s3    (corr_bad)
  );

  // corrected symbols of the word
  reg     [5:0] hit_count;
  integer       lane;

  always @* begin
    hit_count = 6'd0;
    for (lane = 0; lane < KD_WORD_BYTES; lane = lane + 1) begin
      hit_count = hit_count + {5'd0, corr_hit[lane]};
    end
  end

  // output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      ev_corr_sym  <= 8'd0;
      ev_uncorr_cw <= 4'd0;
    end else begin
      out_valid    <= fdec_valid_r3;
      ev_corr_sym  <= fdec_valid_r3 ? {2'b00, hit_count} : 8'd0;
      ev_uncorr_cw <= {3'b000, dec_en && !dec_good};
    end
  end

  always @(posedge clk) begin
    out_data <= cfg_corr_en ? (fdec_data_r3 ^ corr_err) : fdec_data_r3;
    out_sb   <= {corr_bad | fdec_ecc_bad_r3, fdec_sb_r3};
  end

endmodule
