// Formal harness for the decoder schedule, with the syndrome unit and the solvers replaced by tag
// models and the root check followed by its tag twin
module kd_fv_fdec (
    input wire       clk,
    input wire       rst_n,
    input wire       cfg_corr_en,
    input wire       in_valid,
    input wire [8:0] in_widx
);

  `include "kd_frame.vh"
  `include "kd_word.vh"

  localparam CW = KD_RS_CW_PER_ROW;
  localparam SOLVERS = 3;
  localparam LAM_W = 72;
  localparam [7:0] BUF_DELAY = 204;

  wire                 out_valid;
  wire [KD_WORD_W-1:0] out_data;
  wire [  KD_SB_W-1:0] out_sb;
  wire [          7:0] ev_corr_sym;
  wire [          3:0] ev_uncorr_cw;
  wire                 ev_ecc_corr;
  wire                 ev_ecc_uncorr;

  kd_fdec u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_corr_en   (cfg_corr_en),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .in_valid      (in_valid),
      .in_data       ({KD_WORD_W{1'b0}}),
      .in_sb         ({{(KD_SB_W - KD_SB_WIDX_LSB - KD_SB_WIDX_W) {1'b0}}, in_widx, 1'b0}),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .ev_corr_sym   (ev_corr_sym),
      .ev_uncorr_cw  (ev_uncorr_cw),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr)
  );

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // decoder signals
  wire step = u_dut.step;
  wire row_first = u_dut.row_first;
  wire row_done = u_dut.row_done;
  wire bm_last = u_dut.bm_last;
  wire rd_step = u_dut.rd_step;
  wire rd_load = u_dut.rd_step && u_dut.fdec_row_ready;
  wire [7:0] wr_addr = u_dut.fdec_wr_addr;
  wire [7:0] rd_addr = u_dut.fdec_rd_addr;
  wire dec_en = u_dut.dec_en;
  wire [3:0] dec_cw = u_dut.dec_cw;
  wire [7:0] dec_tag = u_dut.dec_lam[7:0];
  wire [2:0] row_num = u_dut.u_synd.row_num;

  wire [SOLVERS-1:0] solver_done = {
    bm_last && u_dut.g_solver[2].solver_en,
    bm_last && u_dut.g_solver[1].solver_en,
    bm_last && u_dut.g_solver[0].solver_en
  };
  wire [8*SOLVERS-1:0] solver_tag = {
    u_dut.solver_lam[2*LAM_W+:8], u_dut.solver_lam[LAM_W+:8], u_dut.solver_lam[0+:8]
  };

  // tag of the root count
  wire [7:0] count_tag;

  kd_fv_fdec_roots u_roots (
      .clk       (clk),
      .step      (u_dut.u_chk.step),
      .load_fresh(u_dut.u_chk.load_fresh),
      .tag_fresh (u_dut.u_chk.lam_fresh[7:0]),
      .load_held (u_dut.u_chk.load_held),
      .tag_held  (u_dut.u_chk.lam_held[7:0]),
      .eval_en   (u_dut.u_chk.eval_en),
      .eval_sub  (u_dut.u_chk.eval_sub),
      .valid_s1  (u_dut.u_chk.chk_valid_s1),
      .first_s1  (u_dut.u_chk.chk_first_s1),
      .count_tag (count_tag)
  );

  // Row-relative time: steps since the last row_done, and the two rows whose loads can be pending.
  // A row's first word was written 101 steps before its row_done and leaves 103 steps after it.
  localparam IDLE = 127;
  localparam LOAD_AT = 102;

  reg [6:0] since_q;
  reg       overlap_q;
  reg [7:0] first_addr_q;
  reg [7:0] done_addr_q;
  reg [7:0] prev_addr_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_q   <= IDLE;
      overlap_q <= 1'b0;
    end else if (step) begin
      overlap_q <= row_done && since_q == LOAD_AT - 1;
      if (row_first) begin
        first_addr_q <= wr_addr;
      end
      if (row_done) begin
        since_q     <= 7'd0;
        done_addr_q <= first_addr_q;
        prev_addr_q <= done_addr_q;
      end else if (since_q != IDLE) begin
        since_q <= since_q + 7'd1;
      end
    end
  end

  wire       checking = rst_n && started_q;
  wire       row_known = since_q != IDLE;
  wire [2:0] load_row = overlap_q ? row_num - 3'd1 : row_num;
  wire [7:0] load_addr = overlap_q ? prev_addr_q : done_addr_q;
  wire [7:0] fill = u_dut.fdec_fill;

  // every solver that finishes holds a codeword of the row under decision, after 16 iterations
  genvar solver_gen;
  generate
    for (solver_gen = 0; solver_gen < SOLVERS; solver_gen = solver_gen + 1) begin : g_solver_check
      always @* begin
        if (checking && solver_done[solver_gen]) begin
          a_solver_result :
          assert (solver_tag[8*solver_gen+7] && solver_tag[8*solver_gen+4+:3] == row_num);
        end
      end
    end
  endgenerate

  always @* begin
    if (checking) begin
      // a decision writes its own codeword's place, with the root count of its own locator
      if (dec_en) begin
        a_decision_own : assert (dec_tag == {1'b1, row_num, dec_cw} && count_tag == dec_tag);
      end

      // the buffer reads on every step once full, the word written 204 steps before
      a_buffer_delay :
      assert (fill <= BUF_DELAY && (fill == BUF_DELAY || (rd_addr == 8'd0 && wr_addr == fill)) &&
              (fill != BUF_DELAY || wr_addr - rd_addr == BUF_DELAY));

      // the corrector loads 103 steps after each row_done and at no other time, as the row's
      // first word is read
      if (step) begin
        a_load_on_time : assert (rd_load == (since_q == LOAD_AT || overlap_q));
      end
      if (rd_load) begin
        a_load_first_word : assert (rd_addr == load_addr);
      end

      // helpers for the induction
      if (step && row_done) begin
        a_rows_apart : assert (since_q >= LOAD_AT - 1);
      end
      if (u_dut.fdec_row_ok) begin
        a_chain :
        assert (wr_addr - first_addr_q == {1'b0, u_dut.fdec_prev_rword} + 8'd1 &&
                (fill == BUF_DELAY || fill > {1'b0, u_dut.fdec_prev_rword}));
      end
      if (u_dut.fdec_row_ok && row_known && u_dut.fdec_prev_rword < LOAD_AT - 1) begin
        a_chain_after : assert (since_q > u_dut.fdec_prev_rword);
      end
      if (row_known) begin
        a_since_fill : assert (fill == BUF_DELAY || fill >= since_q + 8'd102);
        a_since_addr : assert (wr_addr - done_addr_q == since_q + 8'd102);
      end
      if (overlap_q) begin
        a_overlap :
        assert (since_q == 7'd0 && fill == BUF_DELAY && wr_addr - prev_addr_q == BUF_DELAY);
      end
    end
  end

  // Control helpers for the induction: the solver and check schedules as the README's table gives
  // them, counted in steps after row_done.
  function automatic chk_runs(input [6:0] after);
    chk_runs = after >= 7'd16 && (after < 7'd96 ? after[3:0] <= 4'd11 : after <= 7'd99);
  endfunction

  wire [6:0] since_1 = since_q - 7'd1;
  wire [6:0] since_2 = since_q - 7'd2;
  wire       run_now = row_known && chk_runs(since_q);
  wire       run_1 = row_known && since_q >= 7'd1 && chk_runs(since_1);
  wire       run_2 = row_known && since_q >= 7'd2 && chk_runs(since_2);

  always @* begin
    if (checking) begin
      a_bm_schedule :
      assert (u_dut.fdec_bm_run == (row_known && since_q < 7'd96) &&
                              (!u_dut.fdec_bm_run || (u_dut.fdec_bm_iter == since_q[3:0] &&
                               u_dut.fdec_bm_slot == since_q[6:4])));
      a_chk_schedule :
      assert (u_dut.fdec_chk_run == run_now && (!run_now || (
                               u_dut.fdec_chk_cnt == since_q[3:0] &&
                               u_dut.fdec_chk_slot == since_q[6:4] - 3'd1)));
      a_chk_pipe :
      assert (u_dut.u_chk.chk_valid_s1 == run_1 && (!run_1 || (
                           u_dut.u_chk.chk_first_s1 == (since_1[1:0] == 2'd0) &&
                           u_dut.u_chk.chk_last_s1 == (since_1[1:0] == 2'd3) &&
                           u_dut.fdec_dec_solver_s1 == since_1[3:2] &&
                           u_dut.fdec_dec_slot_s1 == since_1[6:4] - 3'd1)));
      a_count_pipe :
      assert (u_dut.u_chk.count_valid == (run_2 && since_2[1:0] == 2'd3) && (
                             !u_dut.u_chk.count_valid || (
                             u_dut.fdec_dec_solver_s2 == since_2[3:2] &&
                             u_dut.fdec_dec_slot_s2 == since_2[6:4] - 3'd1)));
      a_row_ready :
      assert (u_dut.fdec_row_ready == ((row_known && since_q == LOAD_AT) || overlap_q));
    end
  end

  genvar cw_gen;

  // Tag helpers: the hold register, the solvers and their result registers
  wire [2:0] slot_now = since_q[6:4];
  wire [2:0] slot_done = slot_now - 3'd1;

  generate
    for (cw_gen = 1; cw_gen < CW; cw_gen = cw_gen + 1) begin : g_hold_check
      wire [4:0] place = cw_gen + slot_now;
      wire [3:0] held = (place > 5'd15) ? 4'd15 : place[3:0];

      always @* begin
        if (checking && row_known && since_q < 7'd96) begin
          a_hold : assert (u_dut.u_synd.hold[8*cw_gen+:8] == {1'b1, row_num, held});
        end
      end
    end
  endgenerate

  wire [3:0] first_a = {1'b0, slot_now};
  wire [3:0] first_b = 4'd6 + slot_now;
  wire [3:0] first_c = 4'd11 + slot_now;
  wire [3:0] done_a = (slot_done > 3'd5) ? 4'd5 : {1'b0, slot_done};
  wire [3:0] done_b = 4'd6 + ((slot_done > 3'd4) ? 4'd4 : {1'b0, slot_done});
  wire [3:0] done_c = 4'd11 + ((slot_done > 3'd4) ? 4'd4 : {1'b0, slot_done});

  always @* begin
    if (checking && row_known && since_q < 7'd96) begin
      a_solver_a :
      assert (u_dut.g_solver[0].u_bm.tag == {1'b1, row_num, first_a} &&
                           u_dut.g_solver[0].u_bm.iterations == {1'b0, since_q[3:0]});
    end
    if (checking && row_known && since_q < 7'd80) begin
      a_solver_b :
      assert (u_dut.g_solver[1].u_bm.tag == {1'b1, row_num, first_b} &&
                           u_dut.g_solver[1].u_bm.iterations == {1'b0, since_q[3:0]});
      a_solver_c :
      assert (u_dut.g_solver[2].u_bm.tag == {1'b1, row_num, first_c} &&
                           u_dut.g_solver[2].u_bm.iterations == {1'b0, since_q[3:0]});
    end
    if (checking && row_known && since_q >= 7'd16 && since_q <= 7'd101) begin
      a_done :
      assert (u_dut.fdec_done_lam[0+:8] == {1'b1, row_num, done_a} &&
                       u_dut.fdec_done_lam[LAM_W+:8] == {1'b1, row_num, done_b} &&
                       u_dut.fdec_done_lam[2*LAM_W+:8] == {1'b1, row_num, done_c});
    end
  end

  // Root check twin helpers: the locator under test, the flags of the last step and the sum so far
  function automatic [3:0] window_cw(input [6:0] after);
    reg [2:0] slot;
    begin
      slot = after[6:4] - 3'd1;
      case (after[3:2])
        2'd0: window_cw = {1'b0, slot};
        2'd1: window_cw = 4'd6 + slot;
        default: window_cw = 4'd11 + slot;
      endcase
    end
  endfunction

  always @* begin
    if (checking && run_now) begin
      a_roots_lam :
      assert (u_roots.lam_tag == {1'b1, row_num, window_cw(
          since_q
      )} && u_roots.scaled == {1'b0, since_q[1:0]});
    end
    if (checking && run_1) begin
      a_roots_flags :
      assert (u_roots.flags_tag_s1 == {1'b1, row_num, window_cw(
          since_1
      )} && u_roots.flags_ok_s1 && u_roots.flags_sub_s1 == since_1[1:0]);
    end
    if (checking && run_2) begin
      a_roots_sum :
      assert (u_roots.sum_tag == {1'b1, row_num, window_cw(
          since_2
      )} && u_roots.sum_windows == (4'b0010 << since_2[1:0]) - 4'd1);
    end
  end

  // results carrying a row's tag, counted per codeword for the current and the previous row, and
  // by the row's load every codeword was solved once and decided once
  generate
    for (cw_gen = 0; cw_gen < CW; cw_gen = cw_gen + 1) begin : g_cw_check
      localparam [3:0] CW_NUM = cw_gen;
      localparam SOLVER = (cw_gen < 6) ? 0 : (cw_gen < 11) ? 1 : 2;
      localparam SLOT = cw_gen - ((cw_gen < 6) ? 0 : (cw_gen < 11) ? 6 : 11);
      // steps after row_done by which the solver and the decision are done
      localparam SOLVED_AT = 16 * SLOT + 16;
      localparam DECIDED_AT = 16 * SLOT + 22 + 4 * SOLVER;

      wire [7:0] tag = {1'b1, row_num, CW_NUM};
      wire [2:0] solved_now = {2'd0, solver_done[0] && solver_tag[0+:8] == tag} +
          {2'd0, solver_done[1] && solver_tag[8+:8] == tag} +
          {2'd0, solver_done[2] && solver_tag[16+:8] == tag};
      wire decided_now = dec_en && dec_tag == tag;
      reg [1:0] solved_q;
      reg [1:0] decided_q;
      reg [1:0] prev_solved_q;
      reg [1:0] prev_decided_q;
      wire [2:0] solved_sum = {1'b0, solved_q} + solved_now;
      wire [1:0] solved_next = (solved_sum > 3'd3) ? 2'd3 : solved_sum[1:0];
      wire [1:0] decided_next = (decided_now && decided_q != 2'd3) ? decided_q + 2'd1 : decided_q;
      wire [1:0] load_solved = overlap_q ? prev_solved_q : solved_q;
      wire [1:0] load_decided = overlap_q ? prev_decided_q : decided_q;
      wire [7:0] pend_tag = u_dut.fdec_pend_lam[LAM_W*cw_gen+:8];

      always @(posedge clk) begin
        if (step && row_done) begin
          prev_solved_q  <= solved_next;
          prev_decided_q <= decided_next;
          solved_q       <= 2'd0;
          decided_q      <= 2'd0;
        end else begin
          solved_q  <= solved_next;
          decided_q <= decided_next;
        end
      end

      always @* begin
        if (checking && rd_load) begin
          a_one_solver : assert (load_solved == 2'd1);
          a_one_decision : assert (load_decided == 2'd1);
          a_ready : assert (pend_tag == {1'b1, load_row, CW_NUM});
        end

        // helpers for the induction
        if (checking && row_known) begin
          a_solved_by : assert (solved_q == (since_q >= SOLVED_AT ? 2'd1 : 2'd0));
          a_decided_by : assert (decided_q == (since_q >= DECIDED_AT ? 2'd1 : 2'd0));
          if (since_q >= DECIDED_AT) begin
            a_pend_by : assert (pend_tag == tag);
          end
        end
        if (checking && overlap_q) begin
          a_prev_done :
          assert (prev_solved_q == 2'd1 && prev_decided_q == 2'd1 &&
                                pend_tag == {1'b1, row_num - 3'd1, CW_NUM});
        end
      end
    end
  endgenerate

endmodule
