// Simulation of the decoder schedule proof with its concurrent assertions
module tb_fv_fdec;

  `include "kd_frame.vh"
  `include "kd_word.vh"

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 in_valid = 1'b0;
  logic [KD_WORD_W-1:0] in_data = '0;
  logic [  KD_SB_W-1:0] in_sb = '0;
  wire                  out_valid;
  wire  [KD_WORD_W-1:0] out_data;
  wire  [  KD_SB_W-1:0] out_sb;
  wire  [          7:0] ev_corr_sym;
  wire  [          3:0] ev_uncorr_cw;
  wire                  ev_ecc_corr;
  wire                  ev_ecc_uncorr;
  int                   density = 82;
  int                   cycles = 60000;
  bit                   mid_resets = 1'b0;

  kd_fdec u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_corr_en   (1'b1),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .in_sb         (in_sb),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .ev_corr_sym   (ev_corr_sym),
      .ev_uncorr_cw  (ev_uncorr_cw),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr)
  );

  always #1 clk = !clk;

  // Frames of 408 words, gapped at random. Now and then the word index jumps, a row is cut short
  // or a word comes with a wrong index, and with MID_RESETS the reset is pulsed in mid-traffic.
  initial begin
    int widx;
    void'($value$plusargs("DENSITY=%d", density));
    void'($value$plusargs("CYCLES=%d", cycles));
    mid_resets = $test$plusargs("MID_RESETS");
    u_dut.u_synd.row_num = 3'($urandom);
    widx = $urandom_range(407);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (mid_resets && $urandom_range(9999) == 0) begin
        rst_n <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
        rst_n <= 1'b1;
      end
      if ($urandom_range(99) < density) begin
        int sent;
        sent = -1;
        case ($urandom_range(
            999
        ))
          0: widx = $urandom_range(407);
          1: sent = $urandom_range(511);
          default: ;
        endcase
        in_valid <= 1'b1;
        in_sb    <= '0;
        in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W] <= 9'((sent >= 0) ? sent : widx);
        widx = (widx == 407) ? 0 : widx + 1;
      end else begin
        in_valid <= 1'b0;
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (10) @(posedge clk);

    if (u_dut.u_fv_sva.loads < cycles * density / 100 / 102 / 2) begin
      $error("only %0d rows were loaded by the corrector", u_dut.u_fv_sva.loads);
    end
    $display("KD-PASS tb_fv_fdec: %0d rows checked at the corrector load", u_dut.u_fv_sva.loads);
    $finish;
  end

endmodule
