// kd_fdec against the model's row decoder, at three symbol error rates or at the code's limit
module tb_fdec;
  import kd_model_pkg::*;

  localparam WORD_W = 320;
  localparam SB_W = 70;
  localparam BAD_LSB = 30;
  localparam ROW_BYTES = 4080;
  localparam ROW_WORDS = 102;
  localparam BUF_WORDS = 204;
  localparam OUT_CYCLES = 4;
  localparam FLUSH_ROWS = 4;
  localparam PHASES = 7;
  localparam LIMIT = 6;
  localparam LIMIT_ROWS = 48;
  localparam CW_SYMBOLS = 255;

  reg               clk = 1'b0;
  reg               rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  reg               cfg_corr_en = 1'b1;
  reg               inj_ecc_single = 1'b0;
  reg               inj_ecc_double = 1'b0;
  reg               in_valid = 1'b0;
  reg  [WORD_W-1:0] in_data = '0;
  reg  [  SB_W-1:0] in_sb = '0;
  wire              out_valid;
  wire [WORD_W-1:0] out_data;
  wire [  SB_W-1:0] out_sb;
  wire [       7:0] ev_corr_sym;
  wire [       3:0] ev_uncorr_cw;
  wire              ev_ecc_corr;
  wire              ev_ecc_uncorr;

  kd_fdec u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_corr_en   (cfg_corr_en),
      .inj_ecc_single(inj_ecc_single),
      .inj_ecc_double(inj_ecc_double),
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

  always #1 clk = ~clk;

  // Phases of part "rates": clean with buffer error insertion, three rates, correction off, mostly
  // uncorrectable. Part "limit" runs only the last phase, with 8 or 9 errors in chosen codewords.
  string phase_name[PHASES] = '{
      "error-free",
      "0.5%",
      "1.5%",
      "3%",
      "1.5%, correction off",
      "8%",
      "8 and 9 symbols"
  };
  int phase_rate[PHASES] = '{0, 500, 1500, 3000, 1500, 8000, 0};  // per 100,000 symbols
  int phase_rows[PHASES] = '{40, 625, 625, 625, 100, 100, LIMIT_ROWS};
  bit phase_corr[PHASES] = '{1, 1, 1, 1, 0, 1, 1};
  bit phase_run[PHASES];
  string part;

  // expected results per phase and what the decoder counted
  longint exp_cw[PHASES];
  longint exp_corr[PHASES];
  longint exp_uncorr[PHASES];
  longint got_corr[PHASES];
  longint got_uncorr[PHASES];
  int cur_phase = 0;
  int ecc_single_sent = 0;
  int ecc_double_sent = 0;
  int ecc_single_seen = 0;
  int ecc_double_seen = 0;
  int words_in = 0;
  int words_out = 0;
  int errors = 0;
  int full_rows = 0;
  int gapped_rows = 0;
  int long_gaps = 0;

  // expected output words
  logic [WORD_W-1:0] exp_data[$];
  logic [SB_W-1:0] exp_sb[$];

  // sampling edge of every input word, and the reverse map
  longint in_edge[$];
  int next_out_index = 0;
  int edge_word[longint];
  int delay_words_min = 1 << 30;
  int delay_words_max = 0;
  int delay_cycles_min = 1 << 30;

  // monitor, on the falling edge after the output register
  always @(negedge clk) begin
    if (rst_n) begin
      got_corr[cur_phase] += ev_corr_sym;
      got_uncorr[cur_phase] += ev_uncorr_cw;
      ecc_single_seen += ev_ecc_corr;
      ecc_double_seen += ev_ecc_uncorr;
    end
    if (out_valid) begin
      logic [WORD_W-1:0] want;
      logic [SB_W-1:0] want_sb;
      longint trigger_edge;
      if (exp_data.size() == 0) begin
        $error("output word %0d with nothing expected", words_out);
        errors++;
      end else begin
        want = exp_data.pop_front();
        want_sb = exp_sb.pop_front();
        if (out_data !== want) begin
          if (errors < 10)
            $error("word %0d: data differs\n got      %h\n expected %h", words_out, out_data, want);
          errors++;
        end
        if (out_sb !== want_sb) begin
          if (errors < 10)
            $error(
                "word %0d: sideband differs\n got      %h\n expected %h", words_out, out_sb, want_sb
            );
          errors++;
        end
      end

      // a word must leave a fixed number of cycles after a later word entered
      trigger_edge = $time - 1 - 2 * OUT_CYCLES;
      if (!edge_word.exists(trigger_edge)) begin
        if (errors < 10)
          $error("word %0d left with no input word %0d cycles before", words_out, OUT_CYCLES);
        errors++;
      end else begin
        int delay_words;
        int delay_cycles;
        delay_words  = edge_word[trigger_edge] - next_out_index;
        delay_cycles = int'(($time - 1 - in_edge[next_out_index]) / 2) + 1;
        if (delay_words < delay_words_min) delay_words_min = delay_words;
        if (delay_words > delay_words_max) delay_words_max = delay_words;
        if (delay_cycles < delay_cycles_min) delay_cycles_min = delay_cycles;
      end
      words_out++;
      next_out_index++;
    end
  end

  // one row, or part of one, with symbol errors at the given rate
  // Rows follow each other with no write of in_valid at a row's end, and the injection strobes
  // are cleared only after the word that set them. Two nonblocking writes of one signal in one time
  // step can be committed out of order in the coverage build.
  // A row with rate below zero takes its symbol errors from limit_count and limit_place instead.
  task automatic drive_row(int row_num, int first_word, int last_word, int rate, bit decoded,
                           bit counted, bit gapped, int inj_word, bit inj_double);
    byte unsigned row[];
    byte unsigned rx[];
    byte unsigned dec[];
    int result[];
    int corrected;
    row = new[ROW_BYTES];
    result = new[16];
    foreach (row[i]) row[i] = 8'($urandom);
    kd_m_rs_encode_row(row);
    rx = new[ROW_BYTES] (row);
    if (rate < 0) limit_errors(rx);
    else begin
      for (int b = 0; b < ROW_BYTES; b++) begin
        if ($urandom_range(0, 99999) < rate) rx[b] ^= 8'($urandom_range(1, 255));
      end
    end

    // what the model makes of it
    dec = new[ROW_BYTES] (rx);
    foreach (result[k]) result[k] = 0;
    if (decoded) begin
      corrected = kd_m_rs_decode_row(dec, int'(phase_corr[cur_phase]), result);
      if (!phase_corr[cur_phase]) dec = new[ROW_BYTES] (rx);
      if (counted) exp_cw[cur_phase] += 16;
      exp_corr[cur_phase] += corrected;
      foreach (result[k]) if (result[k] < 0) exp_uncorr[cur_phase]++;
    end
    if (rate < 0) limit_truth(row, dec, result);

    for (int w = first_word; w <= last_word; w++) begin
      logic [WORD_W-1:0] word;
      logic [WORD_W-1:0] want;
      logic [SB_W-1:0] sb;
      logic [39:0] bad;
      int widx;
      widx = (row_num % 4) * ROW_WORDS + w;
      for (int b = 0; b < 40; b++) begin
        word[WORD_W-1-8*b-:8] = rx[40*w+b];
        want[WORD_W-1-8*b-:8] = dec[40*w+b];
        bad[39-b] = result[(40*w+b)%16] < 0;
      end
      sb = SB_W'({$urandom, $urandom, $urandom});
      sb[0] = (widx == 0);
      sb[9:1] = 9'(widx);

      while (gapped && $urandom_range(
          0, 99
      ) < 22) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end

      // now and then a long pause, longer than the solvers need
      if (gapped && $urandom_range(0, 999) < 3) begin
        in_valid <= 1'b0;
        repeat ($urandom_range(100, 400)) @(posedge clk);
        long_gaps++;
      end

      if (w == inj_word) begin
        if (inj_double) begin
          inj_ecc_double <= 1'b1;
          want[256+:2] ^= 2'b11;
          bad[39-:8] = 8'hFF;
          ecc_double_sent++;
        end else begin
          inj_ecc_single <= 1'b1;
          ecc_single_sent++;
        end
      end
      in_valid <= 1'b1;
      in_data <= word;
      in_sb <= sb;
      exp_data.push_back(want);
      exp_sb.push_back({bad, sb[BAD_LSB-1:0]});
      in_edge.push_back($time + 2);
      edge_word[$time+2] = words_in;
      words_in++;
      @(posedge clk);
      if (w == inj_word) begin
        inj_ecc_single <= 1'b0;
        inj_ecc_double <= 1'b0;
      end
    end
  endtask

  // Codewords at the limit of the code. Codeword k of a row holds the row bytes 16 i + k, for its
  // symbols i = 0 to 254, so these patterns put errors at the start of the row, in the parity at its
  // end, in neighbouring symbols and spread over the row. Rows 6 and 7 of every eight put 8 and then
  // 9 errors into all 16 codewords with one pattern.
  localparam PATTERNS = 5;
  int limit_count[16];
  int limit_place[16];
  int limit_eight = 0;
  int limit_nine = 0;
  int limit_full_rows = 0;

  task automatic limit_plan(int row_index);
    for (int k = 0; k < 16; k++) begin
      if (row_index % 8 == 6) limit_count[k] = 8;
      else if (row_index % 8 == 7) limit_count[k] = 9;
      else begin
        case ((row_index + 3 * k) % 6)
          0, 2, 4: limit_count[k] = 8;
          1, 5: limit_count[k] = 9;
          default: limit_count[k] = $urandom_range(0, 7);
        endcase
      end
      limit_place[k] = (row_index % 8 >= 6) ? (row_index / 8) % PATTERNS : (row_index + k) % PATTERNS;
    end
  endtask

  task automatic limit_errors(ref byte unsigned rx[]);
    for (int k = 0; k < 16; k++) begin
      int count;
      int symbol[$];
      int start;
      count = limit_count[k];
      case (limit_place[k])
        0: for (int i = 0; i < count; i++) symbol.push_back(i);
        1: for (int i = 0; i < count; i++) symbol.push_back(CW_SYMBOLS - 1 - i);
        2: begin
          start = $urandom_range(0, CW_SYMBOLS - count);
          for (int i = 0; i < count; i++) symbol.push_back(start + i);
        end
        3: begin
          start = $urandom_range(0, 27);
          for (int i = 0; i < count; i++) symbol.push_back(start + 28 * i);
        end
        default:
        while (symbol.size() < count) begin
          int pick;
          bit taken;
          pick  = $urandom_range(0, CW_SYMBOLS - 1);
          taken = 1'b0;
          foreach (symbol[i]) if (symbol[i] == pick) taken = 1'b1;
          if (!taken) symbol.push_back(pick);
        end
      endcase
      foreach (symbol[i]) rx[16*symbol[i]+k] ^= 8'($urandom_range(1, 255));
    end
  endtask

  // Eight errors must come back as the row that was sent and nine must be refused, whatever the
  // model says. The decoder itself is compared with the model word by word.
  task automatic limit_truth(byte unsigned row[], byte unsigned dec[], int result[]);
    for (int k = 0; k < 16; k++) begin
      bit restored;
      restored = 1'b1;
      for (int i = 0; i < CW_SYMBOLS; i++) if (dec[16*i+k] != row[16*i+k]) restored = 1'b0;
      if (limit_count[k] <= 8 && (result[k] != limit_count[k] || !restored)) begin
        $error("codeword %0d with %0d errors: model gives %0d, restored %0d", k, limit_count[k],
               result[k], restored);
        errors++;
      end
      if (limit_count[k] == 9 && result[k] >= 0) begin
        $error("codeword %0d with 9 errors: the model corrected %0d symbols", k, result[k]);
        errors++;
      end
      if (limit_count[k] == 8) limit_eight++;
      if (limit_count[k] == 9) limit_nine++;
    end
  endtask

  int row_num = 3;
  int resets = 0;

  // a reset in mid-row drops what the decoder holds, and it starts over
  task automatic reset_midstream();
    row_num++;
    drive_row(row_num, 0, 39, 3000, 1'b0, 1'b0, 1'b0, -1, 1'b0);
    in_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    exp_data.delete();
    exp_sb.delete();
    next_out_index = words_in;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    resets++;

    // the stream comes back in the middle of another row
    row_num = 3;
    drive_row(row_num, 30, ROW_WORDS - 1, 3000, 1'b0, 1'b0, 1'b1, -1, 1'b0);
  endtask

  task automatic run_rows(int count, int rate, bit counted, bit ecc_inject);
    for (int r = 0; r < count; r++) begin
      bit gapped;
      int inj_word;
      row_num++;
      gapped = $urandom_range(0, 1);
      if (gapped) gapped_rows++;
      else full_rows++;
      inj_word = (ecc_inject && r % 4 == 1) ? $urandom_range(0, ROW_WORDS - 1) : -1;
      drive_row(row_num, 0, ROW_WORDS - 1, rate, 1'b1, counted, gapped, inj_word, r % 8 == 5);
    end
  endtask

  task automatic run_limit_rows();
    for (int r = 0; r < LIMIT_ROWS; r++) begin
      bit gapped;
      row_num++;
      gapped = $urandom_range(0, 1);
      if (gapped) gapped_rows++;
      else full_rows++;
      limit_plan(r);
      if (r % 8 >= 6) limit_full_rows++;
      drive_row(row_num, 0, ROW_WORDS - 1, -1, 1'b1, 1'b1, gapped, -1, 1'b0);
    end
  endtask

  initial begin
    if (!$value$plusargs("PART=%s", part)) part = "rates";
    if (part != "rates" && part != "limit") begin
      $error("no part named %s", part);
      errors++;
    end
    foreach (phase_run[p]) phase_run[p] = (part == "limit") == (p == LIMIT);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // the stream starts in the middle of a row, which must pass untouched
    drive_row(row_num, 60, ROW_WORDS - 1, 3000, 1'b0, 1'b0, 1'b0, -1, 1'b0);

    for (int p = 0; p < PHASES; p++) begin
      if (!phase_run[p]) continue;
      cur_phase = p;
      cfg_corr_en <= phase_corr[p];
      if (p == LIMIT) run_limit_rows();
      else run_rows(phase_rows[p], phase_rate[p], 1'b1, p == 0);

      // a row cut short by a grid jump after the first rate
      if (p == 1) begin
        row_num++;
        drive_row(row_num, 0, 50, 3000, 1'b0, 1'b0, 1'b1, -1, 1'b0);
        row_num = 3;
      end
      run_rows(FLUSH_ROWS, 0, 1'b0, 1'b0);
      if (p == 2) reset_midstream();
    end

    // the last words stay in the buffer until more arrive
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);
    if (exp_data.size() != BUF_WORDS) begin
      $error("%0d words still expected, the buffer holds %0d", exp_data.size(), BUF_WORDS);
      errors++;
    end

    for (int p = 0; p < PHASES; p++) begin
      if (!phase_run[p]) continue;
      $display(
          "fdec %s: %0d codewords, corrected symbols %0d (model %0d), uncorrectable %0d (model %0d)",
          phase_name[p], exp_cw[p], got_corr[p], exp_corr[p], got_uncorr[p], exp_uncorr[p]);
      if (got_corr[p] != exp_corr[p] || got_uncorr[p] != exp_uncorr[p]) begin
        $error("phase %s: counts differ from the model", phase_name[p]);
        errors++;
      end
    end
    if (part == "rates") begin
      if (exp_corr[0] != 0 || exp_uncorr[0] != 0 || got_corr[0] != 0 || got_uncorr[0] != 0) begin
        $error("error-free rows gave corrections");
        errors++;
      end
      if (exp_uncorr[4] == 0 || exp_corr[1] == 0) begin
        $error("the error rates did not exercise correction and detection");
        errors++;
      end
      if (ecc_single_seen != ecc_single_sent || ecc_double_seen != ecc_double_sent ||
          ecc_single_sent == 0 || ecc_double_sent == 0) begin
        $error("buffer errors: %0d/%0d single, %0d/%0d double seen/sent", ecc_single_seen,
               ecc_single_sent, ecc_double_seen, ecc_double_sent);
        errors++;
      end
      $display("fdec buffer errors inserted: %0d single (all corrected), %0d double (all flagged)",
               ecc_single_sent, ecc_double_sent);
    end else begin
      $display("fdec limit: %0d codewords with 8 errors, %0d with 9, %0d rows with all 16 at one count",
               limit_eight, limit_nine, limit_full_rows);
      if (limit_eight == 0 || limit_nine == 0 || got_uncorr[LIMIT] != limit_nine) begin
        $error("limit rows: %0d codewords flagged, %0d had 9 errors", got_uncorr[LIMIT], limit_nine);
        errors++;
      end
    end
    $display(
        "fdec %0d words in, %0d out, %0d rows at full rate, %0d gapped, %0d long pauses, %0d reset",
        words_in, words_out, full_rows, gapped_rows, long_gaps, resets);
    if (delay_words_min != BUF_WORDS || delay_words_max != BUF_WORDS) begin
      $error("delay varies from %0d to %0d valid words", delay_words_min, delay_words_max);
      errors++;
    end
    $display(
        "fdec delay measured by make test: %0d to %0d valid words plus %0d cycles, %0d cycles at full rate",
        delay_words_min, delay_words_max, OUT_CYCLES + 1, delay_cycles_min);
    if (errors == 0) $display("KD-PASS tb_fdec");
    else $display("KD-FAIL tb_fdec: %0d errors", errors);
    $finish;
  end
endmodule
