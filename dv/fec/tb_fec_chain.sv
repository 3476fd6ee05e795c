// kd_fenc into kd_fdec through a channel that adds symbol errors
module tb_fec_chain;
  import kd_model_pkg::*;

  localparam WORD_W = 320;
  localparam SB_W = 70;
  localparam BAD_LSB = 30;
  localparam ROW_BYTES = 4080;
  localparam ROW_WORDS = 102;
  localparam ROWS = 300;
  localparam FLUSH_ROWS = 3;
  localparam RATE = 2000;  // per 100,000 symbols

  reg               clk = 1'b0;
  reg               rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  reg               in_valid = 1'b0;
  reg  [WORD_W-1:0] in_data = '0;
  reg  [  SB_W-1:0] in_sb = '0;
  wire              enc_valid;
  wire [WORD_W-1:0] enc_data;
  wire [  SB_W-1:0] enc_sb;
  reg  [WORD_W-1:0] chan_err = '0;
  wire              out_valid;
  wire [WORD_W-1:0] out_data;
  wire [  SB_W-1:0] out_sb;
  wire [       7:0] ev_corr_sym;
  wire [       3:0] ev_uncorr_cw;
  wire              ev_ecc_corr;
  wire              ev_ecc_uncorr;

  kd_fenc u_fenc (
      .clk        (clk),
      .rst_n      (rst_n),
      .inj_fec_sym(1'b0),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .in_sb      (in_sb),
      .out_valid  (enc_valid),
      .out_data   (enc_data),
      .out_sb     (enc_sb)
  );

  kd_fdec u_fdec (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_corr_en   (1'b1),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .in_valid      (enc_valid),
      .in_data       (enc_data ^ chan_err),
      .in_sb         (enc_sb),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .ev_corr_sym   (ev_corr_sym),
      .ev_uncorr_cw  (ev_uncorr_cw),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr)
  );

  always #1 clk = ~clk;

  logic   [WORD_W-1:0] chan_q         [$];
  logic   [WORD_W-1:0] exp_data       [$];
  logic   [  SB_W-1:0] exp_sb         [$];
  longint              exp_corr = 0;
  longint              exp_uncorr = 0;
  longint              got_corr = 0;
  longint              got_uncorr = 0;
  int                  clean_rows = 0;
  int                  errors = 0;
  int                  words_out = 0;

  // the channel error of each encoder word, set up before the decoder samples it
  always @(negedge clk) begin
    if (enc_valid) chan_err = chan_q.pop_front();
    else chan_err = '0;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      got_corr += ev_corr_sym;
      got_uncorr += ev_uncorr_cw;
      if (ev_ecc_corr || ev_ecc_uncorr) begin
        $error("row buffer error without insertion");
        errors++;
      end
    end
    if (out_valid) begin
      logic [WORD_W-1:0] want;
      logic [  SB_W-1:0] want_sb;
      want = exp_data.pop_front();
      want_sb = exp_sb.pop_front();
      if (out_data !== want || out_sb !== want_sb) begin
        if (errors < 10) $error("word %0d differs from the model", words_out);
        errors++;
      end
      words_out++;
    end
  end

  // Rows follow each other with no write of in_valid at a row's end, because two nonblocking
  // writes of one signal in one time step can be committed out of order in the coverage build.
  task automatic drive_row(int row_num, int rate, bit gapped);
    byte unsigned row[];
    byte unsigned line[];
    byte unsigned dec[];
    int result[];
    bit clean;
    row = new[ROW_BYTES];
    result = new[16];
    foreach (row[i]) row[i] = 8'($urandom);

    // the encoder ignores the parity area it is given
    line = new[ROW_BYTES] (row);
    kd_m_rs_encode_row(line);
    dec = new[ROW_BYTES] (line);
    for (int b = 0; b < ROW_BYTES; b++) begin
      if ($urandom_range(0, 99999) < rate) dec[b] ^= 8'($urandom_range(1, 255));
    end
    for (int w = 0; w < ROW_WORDS; w++) begin
      logic [WORD_W-1:0] err;
      for (int b = 0; b < 40; b++) err[WORD_W-1-8*b-:8] = dec[40*w+b] ^ line[40*w+b];
      chan_q.push_back(err);
    end
    exp_corr += kd_m_rs_decode_row(dec, 1, result);
    clean = 1'b1;
    foreach (result[k])
      if (result[k] < 0) begin
        exp_uncorr++;
        clean = 1'b0;
      end

    // a row without uncorrectable codewords must come back exactly as encoded
    if (clean) begin
      clean_rows++;
      foreach (dec[b])
      if (dec[b] != line[b]) begin
        $error("model left row %0d different from the encoded row", row_num);
        errors++;
        break;
      end
    end

    for (int w = 0; w < ROW_WORDS; w++) begin
      logic [WORD_W-1:0] word;
      logic [WORD_W-1:0] want;
      logic [SB_W-1:0] sb;
      logic [39:0] bad;
      int widx;
      widx = (row_num % 4) * ROW_WORDS + w;
      for (int b = 0; b < 40; b++) begin
        word[WORD_W-1-8*b-:8] = row[40*w+b];
        want[WORD_W-1-8*b-:8] = dec[40*w+b];
        bad[39-b] = result[(40*w+b)%16] < 0;
      end
      sb = SB_W'({$urandom, $urandom, $urandom});
      sb[0] = (widx == 0);
      sb[9:1] = 9'(widx);
      while (gapped && $urandom_range(
          0, 99
      ) < 18) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_data <= word;
      in_sb <= sb;
      exp_data.push_back(want);
      exp_sb.push_back({bad, sb[BAD_LSB-1:0]});
      @(posedge clk);
    end
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int r = 0; r < ROWS + FLUSH_ROWS; r++) begin
      drive_row(r, r < ROWS ? RATE : 0, r % 2 == 1);
    end
    in_valid <= 1'b0;
    repeat (30) @(posedge clk);

    if (got_corr != exp_corr || got_uncorr != exp_uncorr) begin
      $error("counts differ from the model");
      errors++;
    end
    if (exp_data.size() != 204) begin
      $error("%0d words left in the decoder, expected 204", exp_data.size());
      errors++;
    end
    $display(
        "chain: %0d rows at 2%%, corrected symbols %0d (model %0d), uncorrectable %0d (model %0d), %0d rows restored exactly",
        ROWS, got_corr, exp_corr, got_uncorr, exp_uncorr, clean_rows);
    if (errors == 0) $display("KD-PASS tb_fec_chain");
    else $display("KD-FAIL tb_fec_chain: %0d errors", errors);
    $finish;
  end
endmodule
