// Decoder schedule properties as concurrent assertions, for the decoder built with the tag
// models of the syndrome unit and the solvers

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_fv_fdec_sva #(
    parameter CW = 16,
    parameter SOLVERS = 3,
    parameter BUF_DELAY = 204,
    parameter LOAD_AFTER = 103
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 step,
    input logic                 row_first,
    input logic                 row_done,
    input logic                 rd_step,
    input logic                 row_ready,
    input logic [          7:0] wr_addr,
    input logic [          7:0] rd_addr,
    input logic [  SOLVERS-1:0] solver_done,
    input logic [8*SOLVERS-1:0] solver_tag,
    input logic                 dec_en,
    input logic [          3:0] dec_cw,
    input logic [          7:0] dec_tag,
    input logic [          2:0] row_num,
    input logic [          2:0] row_num_next,
    input logic [     8*CW-1:0] pend_tag,
    // root check, for the tag twin of its datapath
    input logic                 chk_step,
    input logic                 chk_load_fresh,
    input logic [          7:0] chk_tag_fresh,
    input logic                 chk_load_held,
    input logic [          7:0] chk_tag_held,
    input logic                 chk_eval_en,
    input logic [          1:0] chk_eval_sub,
    input logic                 chk_valid_s1,
    input logic                 chk_first_s1
);

  wire [7:0] count_tag;

  kd_fv_fdec_roots u_roots (
      .clk       (clk),
      .step      (chk_step),
      .load_fresh(chk_load_fresh),
      .tag_fresh (chk_tag_fresh),
      .load_held (chk_load_held),
      .tag_held  (chk_tag_held),
      .eval_en   (chk_eval_en),
      .eval_sub  (chk_eval_sub),
      .valid_s1  (chk_valid_s1),
      .first_s1  (chk_first_s1),
      .count_tag (count_tag)
  );

  // every word written: its step number and, once its row completes, that row's number
  longint       steps = 0;
  longint       written_step      [256];
  bit           row_start         [256];
  bit     [2:0] row_of            [256];
  bit     [7:0] first_addr = 8'd0;
  bit           chain = 1'b0;
  int           solved            [  8] [CW];
  int           decided           [  8] [CW];
  int           loads = 0;
  longint       last_done = -1000;
  longint       prev_done = -1000;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps = 0;
      chain = 1'b0;
      last_done = -1000;
      prev_done = -1000;
      foreach (row_start[addr]) begin
        row_start[addr] = 1'b0;
        written_step[addr] = -1;
      end
    end else begin
      for (int solver = 0; solver < SOLVERS; solver++) begin
        if (solver_done[solver] && solver_tag[8*solver+7]) begin
          solved[solver_tag[8*solver+4+:3]][solver_tag[8*solver+:4]]++;
        end
      end
      if (dec_en && dec_tag[7]) begin
        decided[dec_tag[6:4]][dec_tag[3:0]]++;
      end
      if (rd_step && row_ready) begin
        loads++;
      end
      if (step) begin
        written_step[wr_addr] = steps;
        row_start[wr_addr] = 1'b0;
        if (row_first) begin
          first_addr = wr_addr;
          chain = 1'b1;
        end
        if (row_done) begin
          prev_done = last_done;
          last_done = steps;
        end
        if (row_done && chain) begin
          row_start[first_addr] = 1'b1;
          row_of[first_addr] = row_num_next;
          chain = 1'b0;
          for (int cw = 0; cw < CW; cw++) begin
            solved[row_num_next][cw]  = 0;
            decided[row_num_next][cw] = 0;
          end
        end
        steps++;
      end
    end
  end

  // the row leaving and its results, as seen before this edge updates them
  wire       rd_load = rd_step && row_ready;
  wire       row_start_read = row_start[rd_addr];
  wire [2:0] row_read = row_of[rd_addr];

  function automatic bit row_ready_all(input bit [2:0] row);
    row_ready_all = 1'b1;
    for (int cw = 0; cw < CW; cw++) begin
      if (pend_tag[8*cw+:8] != {1'b1, row, 4'(cw)}) begin
        row_ready_all = 1'b0;
      end
    end
  endfunction

  function automatic bit row_solved_once(input bit [2:0] row);
    row_solved_once = 1'b1;
    for (int cw = 0; cw < CW; cw++) begin
      if (solved[row][cw] != 1) begin
        row_solved_once = 1'b0;
      end
    end
  endfunction

  function automatic bit row_decided_once(input bit [2:0] row);
    row_decided_once = 1'b1;
    for (int cw = 0; cw < CW; cw++) begin
      if (decided[row][cw] != 1) begin
        row_decided_once = 1'b0;
      end
    end
  endfunction

  generate
    for (genvar solver = 0; solver < SOLVERS; solver++) begin : g_solver
      a_solver_result :
      assert property (@(posedge clk) disable iff (!rst_n) solver_done[solver] |->
          solver_tag[8*solver+7] && solver_tag[8*solver+4+:3] == row_num);
    end
  endgenerate

  a_decision_own :
  assert property (@(posedge clk) disable iff (!rst_n) dec_en |->
      dec_tag == {1'b1, row_num, dec_cw} && count_tag == dec_tag);

  // every word is read exactly 204 steps after it was written, and the buffer reads on every step
  // once it has held 204 words
  a_buffer_delay :
  assert property (@(posedge clk) disable iff (!rst_n) rd_step |->
      steps - written_step[rd_addr] == BUF_DELAY);

  a_buffer_reads :
  assert property (@(posedge clk) disable iff (!rst_n) step && steps >= BUF_DELAY |-> rd_step);

  // the corrector loads 103 steps after each row_done and at no other time
  a_load_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) step |->
      rd_load == (steps - last_done == LOAD_AFTER || steps - prev_done == LOAD_AFTER));

  a_load_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) rd_step |-> rd_load == row_start_read);

  a_one_solver :
  assert property (@(posedge clk) disable iff (!rst_n) rd_load |-> row_solved_once(row_read));

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) rd_load |-> row_decided_once(row_read));

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_load |-> row_ready_all(row_read));

endmodule
/* verilator lint_on SYNCASYNCNET */

bind kd_fdec kd_fv_fdec_sva u_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .row_first(row_first),
    .row_done(row_done),
    .rd_step(rd_step),
    .row_ready(fdec_row_ready),
    .wr_addr(fdec_wr_addr),
    .rd_addr(fdec_rd_addr),
    .solver_done({
      bm_last && g_solver[2].solver_en,
      bm_last && g_solver[1].solver_en,
      bm_last && g_solver[0].solver_en
    }),
    .solver_tag({solver_lam[2*72+:8], solver_lam[72+:8], solver_lam[0+:8]}),
    .dec_en(dec_en),
    .dec_cw(dec_cw),
    .dec_tag(dec_lam[7:0]),
    .row_num(u_synd.row_num),
    .row_num_next(u_synd.row_num_next),
    .pend_tag({
      fdec_pend_lam[15*72+:8],
      fdec_pend_lam[14*72+:8],
      fdec_pend_lam[13*72+:8],
      fdec_pend_lam[12*72+:8],
      fdec_pend_lam[11*72+:8],
      fdec_pend_lam[10*72+:8],
      fdec_pend_lam[9*72+:8],
      fdec_pend_lam[8*72+:8],
      fdec_pend_lam[7*72+:8],
      fdec_pend_lam[6*72+:8],
      fdec_pend_lam[5*72+:8],
      fdec_pend_lam[4*72+:8],
      fdec_pend_lam[3*72+:8],
      fdec_pend_lam[2*72+:8],
      fdec_pend_lam[72+:8],
      fdec_pend_lam[0+:8]
    }),
    .chk_step(u_chk.step),
    .chk_load_fresh(u_chk.load_fresh),
    .chk_tag_fresh(u_chk.lam_fresh[7:0]),
    .chk_load_held(u_chk.load_held),
    .chk_tag_held(u_chk.lam_held[7:0]),
    .chk_eval_en(u_chk.eval_en),
    .chk_eval_sub(u_chk.eval_sub),
    .chk_valid_s1(u_chk.chk_valid_s1),
    .chk_first_s1(u_chk.chk_first_s1)
);
