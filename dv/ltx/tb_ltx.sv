// Line transmit testbench
`timescale 1ns / 1ps
module tb_ltx;
  import kd_model_pkg::*;

  localparam WORDS = 408;
  localparam FRAME_BYTES = 16320;
  localparam LANES = 20;
  localparam PIPE_CYCLES = 2;
  localparam LATENCY_BUDGET = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  always #1.176 clk = ~clk;

  reg cfg_prbs_en = 1'b0;
  reg cfg_lpbk_ne = 1'b0;
  reg cfg_lpbk_fe = 1'b0;
  reg in_valid = 1'b0;
  reg [319:0] in_data = '0;
  reg [69:0] in_sb = '0;
  reg line_rx_valid = 1'b0;
  reg [319:0] line_rx_data = '0;
  wire line_tx_valid;
  wire [319:0] line_tx_data;
  wire rx_valid;
  wire [319:0] rx_data;

  kd_ltx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_prbs_en  (cfg_prbs_en),
      .cfg_lpbk_ne  (cfg_lpbk_ne),
      .cfg_lpbk_fe  (cfg_lpbk_fe),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_sb        (in_sb),
      .line_rx_valid(line_rx_valid),
      .line_rx_data (line_rx_data),
      .line_tx_valid(line_tx_valid),
      .line_tx_data (line_tx_data),
      .rx_valid     (rx_valid),
      .rx_data      (rx_data)
  );

  int errors = 0;
  int checks = 0;
  int unsigned run_seed;

  // frame content, a hash of run, frame and byte so nothing has to be stored
  function automatic byte unsigned frame_byte(int unsigned f, int unsigned b);
    int unsigned x;
    x = run_seed ^ (f * 32'h9E3779B1) ^ (b * 32'h85EBCA77);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    x = x ^ (x >> 15);
    return x[7:0];
  endfunction

  // expected lane word k of frame f on lane l
  function automatic logic [15:0] lane_word(int unsigned f, int unsigned k, int unsigned l);
    int unsigned inc;
    int unsigned b;
    logic [15:0] w;
    int unsigned n;
    n   = (f + n_offset) % 240;
    inc = 20 * (k / 8) + ((l + 20 - (n % 20)) % 20);
    b   = 16 * inc + 2 * (k % 8);
    w   = {frame_byte(f, b), frame_byte(f, b + 1)};
    if (b == 4) w[7:0] = n;
    return w;
  endfunction

  // the reference model's distribution of the same frame, as a second opinion
  shortint unsigned model_lanes[];
  function automatic void model_frame(int unsigned f);
    byte unsigned fr[];
    fr = new[FRAME_BYTES];
    for (int b = 0; b < FRAME_BYTES; b++) fr[b] = frame_byte(f, b);
    model_lanes = new[WORDS * LANES];
    kd_m_lanes_from_frame(fr, (f + n_offset) % 240, model_lanes);
  endfunction

  // traffic and monitor state
  // A stream that starts inside frame 0 makes that frame number 239, because
  // the frame counter only steps on sof.
  int unsigned start_word = 0;
  int unsigned n_offset = 0;
  bit noise = 0;
  int unsigned frames_to_send;
  int unsigned words_sent;
  int unsigned words_seen;
  int unsigned valid_pct;
  bit sending = 0;
  bit checking = 0;
  longint unsigned cycle = 0;
  longint unsigned in_cycle[$];
  int lat_max;
  longint lat_sum;
  int lat_count;

  always @(posedge clk) cycle <= cycle + 1;

  // driver
  // valid_pct 82 spreads the gaps evenly like the line, anything else is random
  int unsigned spread_acc = 0;
  function automatic bit take_valid();
    if (valid_pct == 82) begin
      spread_acc += 82;
      if (spread_acc >= 100) begin
        spread_acc -= 100;
        return 1'b1;
      end
      return 1'b0;
    end
    return $urandom_range(99) < valid_pct;
  endfunction

  always @(posedge clk) begin
    if (noise) begin
      in_valid <= $urandom_range(1);
      in_data  <= {10{$urandom}};
      in_sb    <= {3{$urandom}};
    end else if (sending && words_sent < frames_to_send * WORDS && take_valid()) begin
      int unsigned f, w;
      f = words_sent / WORDS;
      w = words_sent % WORDS;
      in_valid <= 1'b1;
      for (int i = 0; i < 40; i++) in_data[319-8*i-:8] <= frame_byte(f, 40 * w + i);
      in_sb <= '0;
      in_sb[0] <= (w == 0);
      in_sb[9:1] <= w[8:0];
      in_cycle.push_back(cycle + 1);
      words_sent <= words_sent + 1;
    end else begin
      in_valid <= 1'b0;
      in_data  <= {10{32'hDEAD_BEEF}};
    end
  end

  // distribution monitor
  always @(posedge clk) begin
    if (checking) begin
      if (line_tx_valid) begin
        int unsigned f, k;
        f = words_seen / WORDS;
        k = words_seen % WORDS;
        checks++;
        if (k == 0 || words_seen == start_word) model_frame(f);
        for (int l = 0; l < LANES; l++) begin
          if (model_lanes[k*LANES+l] !== lane_word(f, k, l)) begin
            errors++;
            if (errors < 10)
              $error(
                  "frame %0d lane word %0d lane %0d: model %h, testbench %h",
                  f,
                  k,
                  l,
                  model_lanes[k*LANES+l],
                  lane_word(
                      f, k, l
                  )
              );
          end
          if (line_tx_data[16*l+:16] !== lane_word(f, k, l)) begin
            errors++;
            if (errors < 10)
              $error(
                  "frame %0d lane word %0d lane %0d: got %h want %h",
                  f,
                  k,
                  l,
                  line_tx_data[16*l+:16],
                  lane_word(
                      f, k, l
                  )
              );
          end
        end
        // latency from a row's first client word to the lane word holding it
        if ((k == 0 || k == 96 || k == 200 || k == 304) && words_seen >= start_word + 8) begin
          int lat;
          int unsigned row_word;
          row_word = f * WORDS + (k == 0 ? 0 : k == 96 ? 102 : k == 200 ? 204 : 306);
          lat = cycle - in_cycle[row_word-start_word];
          lat_sum += lat;
          lat_count++;
          if (lat > lat_max) lat_max = lat;
        end
        words_seen <= words_seen + 1;
      end
    end
  end

  // cadence: once the first group is in, every valid word gives a lane word
  // exactly PIPE_CYCLES later
  int cadence_errors = 0;
  bit in_q[PIPE_CYCLES+1];
  int unsigned valid_in_count;
  always @(posedge clk) begin
    in_q[0] <= in_valid;
    for (int i = 1; i <= PIPE_CYCLES; i++) in_q[i] <= in_q[i-1];
    if (checking && !cfg_prbs_en && !cfg_lpbk_fe) begin
      if (in_q[PIPE_CYCLES-1] && valid_in_count >= 8 && !line_tx_valid) cadence_errors++;
      if (!in_q[PIPE_CYCLES-1] && line_tx_valid) cadence_errors++;
      if (in_q[PIPE_CYCLES-1]) valid_in_count <= valid_in_count + 1;
    end
  end

  // the inputs keep toggling through reset, and nothing may come out
  task automatic do_reset();
    noise = 1;
    #0.3 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) noise = 0;
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (4) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n && (line_tx_valid || rx_valid)) begin
      errors++;
      $error("valid out during reset");
    end
  end

  task automatic run_traffic(int unsigned frames, int unsigned pct, int unsigned first_word = 0);
    do_reset();
    start_word = first_word;
    n_offset = first_word != 0 ? 239 : 0;
    words_sent = first_word;
    words_seen = first_word;
    valid_in_count = 0;
    in_cycle.delete();
    lat_max = 0;
    lat_sum = 0;
    lat_count = 0;
    cadence_errors = 0;
    frames_to_send = frames;
    valid_pct = pct;
    checking = 1;
    sending = 1;
    wait (words_sent == frames * WORDS);
    repeat (20) @(posedge clk);
    sending  = 0;
    checking = 0;
    if (words_seen != frames * WORDS - 8) begin
      errors++;
      $error("%0d lane words out for %0d frame words in, want %0d", words_seen - first_word,
             words_sent - first_word, frames * WORDS - 8 - first_word);
    end
    if (cadence_errors != 0) begin
      errors++;
      $error("valid cadence broken %0d times", cadence_errors);
    end
    $display(
        "distribution at %0d%% valid: %0d frames, %0d lane words checked, row latency max %0d mean %0.1f cycles",
        pct, frames, words_seen, lat_max, real'(lat_sum) / lat_count);
    if (pct == 82 && lat_max > LATENCY_BUDGET) begin
      errors++;
      $error("latency %0d over the budget of %0d cycles", lat_max, LATENCY_BUDGET);
    end
  endtask

  // PRBS-31 recurrence b(n) = b(n-31) ^ b(n-28), all ones after reset
  task automatic run_prbs(int unsigned steps);
    bit hist[$];
    int unsigned seen;
    logic [15:0] want;
    do_reset();
    cfg_prbs_en = 1'b1;
    for (int i = 0; i < 31; i++) hist.push_back(1'b1);
    seen = 0;
    words_sent = 0;
    frames_to_send = 1000;
    valid_pct = 82;
    sending = 1;
    while (seen < steps) begin
      @(posedge clk);
      #0.1;
      if (line_tx_valid) begin
        for (int i = 15; i >= 0; i--) begin
          want[i] = hist[hist.size()-31] ^ hist[hist.size()-28];
          hist.push_back(want[i]);
        end
        while (hist.size() > 40) void'(hist.pop_front());
        for (int l = 0; l < LANES; l++) begin
          if (line_tx_data[16*l+:16] !== want) begin
            errors++;
            if (errors < 10)
              $error(
                  "PRBS step %0d lane %0d: got %h want %h", seen, l, line_tx_data[16*l+:16], want
              );
          end
        end
        seen++;
      end
    end
    sending = 0;
    cfg_prbs_en = 1'b0;
    $display("PRBS-31: %0d lane words on each of 20 lanes checked", seen);
  endtask

  // far end sends line_rx back out, near end feeds rx the transmit lanes,
  // and with neither rx carries line_rx
  task automatic run_loopback(bit ne, bit fe, int unsigned cycles);
    bit rx_v;
    logic [319:0] rx_d;
    int bad = 0;
    do_reset();
    cfg_lpbk_ne = ne;
    cfg_lpbk_fe = fe;
    cfg_prbs_en = !fe;
    words_sent = 0;
    frames_to_send = 1000;
    valid_pct = 70;
    sending = 1;
    repeat (3) @(posedge clk);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      rx_v = $urandom_range(99) < 80;
      for (int i = 0; i < 10; i++) rx_d[32*i+:32] = $urandom;
      line_rx_valid = rx_v;
      line_rx_data  = rx_d;
      @(posedge clk);
      #0.1;
      if (fe) begin
        if (line_tx_valid !== rx_v || (rx_v && line_tx_data !== rx_d)) bad++;
      end
      if (ne) begin
        if (!fe && (rx_valid !== line_tx_valid || (rx_valid && rx_data !== line_tx_data))) bad++;
      end else begin
        if (rx_valid !== rx_v || (rx_v && rx_data !== rx_d)) bad++;
      end
      checks++;
    end
    sending = 0;
    if (bad != 0) begin
      errors++;
      $error("loopback ne=%0d fe=%0d: %0d cycles wrong", ne, fe, bad);
    end
    $display("loopback ne=%0d fe=%0d: %0d cycles checked", ne, fe, cycles);
    cfg_lpbk_ne = 1'b0;
    cfg_lpbk_fe = 1'b0;
    cfg_prbs_en = 1'b0;
  endtask

  initial begin
    int unsigned frames_long;
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    if (!$value$plusargs("FRAMES=%d", frames_long)) frames_long = 245;
    run_traffic(30, 100);
    run_seed = run_seed + 17;
    run_traffic(frames_long, 82);
    run_seed = run_seed + 17;
    run_traffic(30, 55);
    run_seed = run_seed + 17;
    run_traffic(25, 70, 8 * $urandom_range(1, 50));
    start_word = 0;
    n_offset   = 0;
    run_prbs(3000);
    do_reset();
    run_loopback(1'b0, 1'b0, 2000);
    run_loopback(1'b0, 1'b1, 2000);
    run_loopback(1'b1, 1'b0, 2000);
    run_loopback(1'b1, 1'b1, 2000);
    if (errors == 0) $display("KD-PASS tb_ltx checks=%0d", checks);
    else $display("KD-FAIL tb_ltx errors=%0d", errors);
    $finish;
  end

endmodule
