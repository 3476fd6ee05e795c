// kd_fenc against the model's row encoder
module tb_fenc;
  import kd_model_pkg::*;

  localparam WORD_W = 320;
  localparam SB_W = 70;
  localparam ROW_BYTES = 4080;
  localparam ROW_WORDS = 102;
  localparam FRAME_WORDS = 408;
  localparam ROWS = 200;
  localparam DELAY = 3;
  localparam PAR_START = 3824;

  reg               clk = 1'b0;
  reg               rst_n = 1'b0;
  reg               inj_fec_sym = 1'b0;
  reg               in_valid = 1'b0;
  reg  [WORD_W-1:0] in_data = '0;
  reg  [  SB_W-1:0] in_sb = '0;
  wire              out_valid;
  wire [WORD_W-1:0] out_data;
  wire [  SB_W-1:0] out_sb;

  kd_fenc u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .inj_fec_sym(inj_fec_sym),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .in_sb      (in_sb),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .out_sb     (out_sb)
  );

  always #1 clk = ~clk;

  // expected words and the cycle each entered
  logic   [WORD_W-1:0] exp_data            [$];
  logic   [  SB_W-1:0] exp_sb              [$];
  longint              exp_cycle           [$];
  longint              inj_time = -1;
  int                  errors = 0;
  int                  words_out = 0;
  int                  injected = 0;
  int                  delay_min = 1 << 30;
  int                  delay_max = 0;

  // monitor
  always @(negedge clk) begin
    if (out_valid) begin
      logic [WORD_W-1:0] want;
      int delay;
      if (exp_data.size() == 0) begin
        $error("output word %0d with nothing expected", words_out);
        errors++;
      end else begin
        want  = exp_data.pop_front();
        // registered at the posedge before this negedge, time in half cycles
        delay = int'(($time - 1 - exp_cycle.pop_front()) / 2);
        if (delay < delay_min) delay_min = delay;
        if (delay > delay_max) delay_max = delay;
        if (inj_time >= 0 && $time - 1 >= inj_time + 4) begin
          want[WORD_W-1-:8] = ~want[WORD_W-1-:8];
          inj_time = -1;
          injected++;
        end
        if ($isunknown(out_data)) begin
          $error("word %0d: unknown bits in the output", words_out);
          errors++;
        end else if (out_data !== want) begin
          if (errors < 10)
            $error("word %0d: data differs, got %h expected %h", words_out, out_data, want);
          errors++;
        end
        if (out_sb !== exp_sb.pop_front()) begin
          $error("word %0d: sideband differs", words_out);
          errors++;
        end
      end
      words_out++;
    end
  end

  // first_word > 0 gives a partial row, whose parity must leave as zero
  task automatic drive_row(int row_num, int first_word, bit gapped);
    byte unsigned row[];
    row = new[ROW_BYTES];
    foreach (row[i]) row[i] = 8'($urandom);
    for (int w = first_word; w < ROW_WORDS; w++) begin
      logic [WORD_W-1:0] word;
      logic [WORD_W-1:0] encoded;
      logic [SB_W-1:0] sb;
      int widx;
      widx = (row_num % 4) * ROW_WORDS + w;
      for (int b = 0; b < 40; b++) word[WORD_W-1-8*b-:8] = row[40*w+b];
      sb = SB_W'({$urandom, $urandom, $urandom});
      sb[0] = (widx == 0);
      sb[9:1] = 9'(widx);
      while (gapped && ($urandom % 100) < 25) idle_cycle();
      in_valid <= 1'b1;
      in_data <= word;
      in_sb <= sb;
      if (w == first_word) begin
        if (first_word == 0) kd_m_rs_encode_row(row);
        else for (int b = PAR_START; b < ROW_BYTES; b++) row[b] = 8'h00;
      end
      for (int b = 0; b < 40; b++) encoded[WORD_W-1-8*b-:8] = row[40*w+b];
      exp_data.push_back(encoded);
      exp_sb.push_back(sb);
      exp_cycle.push_back($time);
      @(posedge clk);
    end
  endtask

  // Two nonblocking writes of in_valid in one time step can be committed out of order in the
  // coverage build, so in_valid is written at most once a cycle and a row ends with no write of
  // its own.
  task automatic idle_cycle();
    in_valid <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    drive_row(3, 60, 1'b0);
    for (int r = 0; r < ROWS; r++) begin
      drive_row(r, 0, r % 3 == 1);
      if (r % 17 == 5) begin
        inj_fec_sym <= 1'b1;
        inj_time = $time;
        idle_cycle();
        inj_fec_sym <= 1'b0;
        // wait until that flip is seen before arming another
        while (inj_time >= 0) @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);

    if (exp_data.size() != 0) begin
      $error("%0d words never left", exp_data.size());
      errors++;
    end
    if (injected == 0) begin
      $error("no symbol error insertion was checked");
      errors++;
    end
    if (delay_min != DELAY || delay_max != DELAY) begin
      $error("delay %0d to %0d cycles, expected %0d", delay_min, delay_max, DELAY);
      errors++;
    end
    $display("fenc: %0d rows, %0d words, %0d inserted symbol errors, delay %0d cycles", ROWS,
             words_out, injected, delay_max);
    if (errors == 0) $display("KD-PASS tb_fenc");
    else $display("KD-FAIL tb_fenc: %0d errors", errors);
    $finish;
  end
endmodule
