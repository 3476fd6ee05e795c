// kd_lrx testbench with its own lane distribution and channel model
module tb_lrx;

  localparam LANES = 20;
  localparam LANE_WORDS = 408;
  localparam LLM_MOD = 240;
  localparam SKEW_MAX = 120;
  localparam SB_W = 70;
  localparam SB_SOF = 0;
  localparam SB_WIDX = 1;
  localparam SB_FNUM = 18;
  localparam SB_LALIGN = 28;
  localparam LATENCY_LIMIT = 40;
  localparam PROV_GRACE = 64;
  localparam READ_DELAY = 140;
  localparam MAX_WORDS = 400000;

  // test settings
  string mode;
  int seed;
  int valid_percent;
  int check_frames;
  int start_frame;
  int cut_frame;

  // channel per physical lane (logical lane, skew in lane words, bit offset)
  int lane_logical[LANES];
  int lane_skew[LANES];
  int lane_bitoff[LANES];
  longint start_pos;
  bit cut_active;
  bit prbs_mode;
  int prbs_flip_at;
  bit check_on;
  longint fas_error_first;
  int fas_error_bits;

  reg clk;
  reg rst_n;
  reg in_valid;
  reg [319:0] in_data;
  reg inj_single;
  reg inj_double;
  wire out_valid;
  wire [319:0] out_data;
  wire [SB_W-1:0] out_sb;
  wire [LANES-1:0] lane_lock;
  wire lane_align;
  wire ev_skew_err;
  wire ev_lane_slip;
  wire ev_ecc_corr;
  wire ev_ecc_uncorr;
  wire [5*LANES-1:0] ev_prbs_err;

  kd_lrx dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_prbs_en   (prbs_mode),
      .inj_ecc_single(inj_single),
      .inj_ecc_double(inj_double),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .lane_lock     (lane_lock),
      .lane_align    (lane_align),
      .ev_skew_err   (ev_skew_err),
      .ev_lane_slip  (ev_lane_slip),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr),
      .ev_prbs_err   (ev_prbs_err)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // FAS bit errors on three FAS of one logical lane, 20 frames apart
  function automatic logic [7:0] fas_byte(longint frame, int index);
    logic [39:0] mask = '0;
    logic [39:0] fixed = 40'hF6F6F62828;
    if (fas_error_first >= 0 && frame >= fas_error_first && frame < fas_error_first + 60 &&
        (frame - fas_error_first) % 20 == 0) begin
      for (int err = 0; err < fas_error_bits; err++) mask[3+8*err] = 1'b1;
    end
    fixed = fixed ^ mask;
    return fixed[39-8*index-:8];
  endfunction

  // frame content, a hash of frame number and byte so the checker can rebuild it
  function automatic logic [7:0] frame_byte(longint frame, int index);
    logic [63:0] mix;
    if (index == 5) return 8'h28;
    if (index == 6) return frame[7:0];
    if (index < 5) return fas_byte(frame, index);
    mix = frame * 64'd16411 + index + longint'(seed) * 64'd1000003;
    mix = mix ^ (mix >> 13);
    mix = mix * 64'h9E3779B97F4A7C15;
    mix = mix ^ (mix >> 29);
    return mix[7:0];
  endfunction

  // lane word k of frame n on logical lane L, LLM in the 6th FAS byte
  function automatic logic [15:0] logical_word(int logical, longint pos);
    longint frame;
    int word;
    int increment;
    int first;
    logic [7:0] hi;
    logic [7:0] lo;
    if (pos < 0) return 16'hA5C3 ^ pos[15:0];
    frame = pos / LANE_WORDS;
    word = pos % LANE_WORDS;
    increment = 20 * (word / 8) + int'((logical - frame % 20 + 20) % 20);
    first = 16 * increment + 2 * (word % 8);
    hi = (first == 5) ? 8'(frame % LLM_MOD) : frame_byte(frame, first);
    lo = (first + 1 == 5) ? 8'(frame % LLM_MOD) : frame_byte(frame, first + 1);
    return {hi, lo};
  endfunction

  // physical lane word after skew and bit offset, bit 15 first
  function automatic logic [15:0] physical_word(int lane, longint count);
    longint first_bit;
    longint word_pos;
    int shift;
    logic [31:0] both;
    first_bit = 16 * (start_pos + count) - 16 * lane_skew[lane] - lane_bitoff[lane];
    word_pos = (first_bit >= 0) ? first_bit / 16 : (first_bit - 15) / 16;
    shift = int'(first_bit - 16 * word_pos);
    both = {
      logical_word(lane_logical[lane], word_pos), logical_word(lane_logical[lane], word_pos + 1)
    };
    return both[31-shift-:16];
  endfunction

  // PRBS-31, x^31 + x^28 + 1, one generator per lane
  logic [30:0] prbs_state[LANES];

  function automatic logic [15:0] prbs_step(int lane);
    logic [15:0] word;
    for (int bit_idx = 15; bit_idx >= 0; bit_idx--) begin
      word[bit_idx] = prbs_state[lane][30] ^ prbs_state[lane][27];
      prbs_state[lane] = {prbs_state[lane][29:0], word[bit_idx]};
    end
    return word;
  endfunction

  // results
  longint in_count;
  longint out_count;
  longint in_mark;
  longint out_mark;
  int cycle;
  int cycle_at[MAX_WORDS];
  int checked_words;
  int bad_words;
  int bad_zero;
  int latency_max;
  int skew_errors;
  int slips;
  int ecc_corr;
  int ecc_uncorr;
  int prbs_errors[LANES];
  bit ever_aligned;
  bit ever_lalign;
  longint last_aligned_pos;
  int double_hits;
  bit out_lalign;
  bit hold_forbidden;
  int slip_lane;
  bit slip_open;
  int slip_bad_bytes;
  int align_drops;
  longint idle_cycles;
  bit align_last;
  bit lane_cut[LANES];

  // FAS misses that meet the lock unit while it holds a new alignment back
  int settle_misses;
  always @(posedge clk)
  if (rst_n && dut.u_lock.arb_state == dut.u_lock.ST_SETTLE && dut.u_lock.any_miss) settle_misses++;

  int errors;
  int reset_edges;

  function automatic void fail(string text);
    errors++;
    $display("ERROR %s", text);
  endfunction

  // check every output word
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (ev_skew_err) skew_errors++;
      if (ev_lane_slip) slips++;
      if (!in_valid) idle_cycles++;
      if (align_last && !lane_align) align_drops++;
      align_last <= lane_align;
      if (ev_ecc_corr) ecc_corr++;
      if (ev_ecc_uncorr) ecc_uncorr++;
      for (int lane = 0; lane < LANES; lane++) prbs_errors[lane] += ev_prbs_err[5*lane+:5];
    end
    if (rst_n && lane_align) ever_aligned = 1'b1;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (reset_edges > 0 && !rst_n && out_valid) fail("out_valid high in reset");
    if (out_valid && rst_n) begin
      out_count++;
      if (out_sb[SB_SOF] !== (out_sb[SB_WIDX+:9] == 0)) begin
        fail($sformatf("sof %0b with word index %0d", out_sb[SB_SOF], out_sb[SB_WIDX+:9]));
      end
      out_lalign = out_sb[SB_LALIGN];
      if (hold_forbidden && !out_sb[SB_LALIGN]) begin
        bad_words++;
        if (bad_words < 8) fail("word held back while lanes stay aligned");
      end
      if (out_sb[SB_LALIGN] && check_on) begin
        check_word();
      end else if (!out_sb[SB_LALIGN]) begin
        last_aligned_pos = -1;
      end
      if (!out_sb[SB_LALIGN] && out_data !== 320'd0) begin
        bad_zero++;
        if (bad_zero < 5) fail($sformatf("data not zero while not aligned"));
      end
    end
  end

  task automatic check_word();
    longint estimate;
    longint frame;
    longint pos;
    int widx;
    int fnum;
    logic [319:0] expected;
    int diff_bits;
    ever_lalign = 1'b1;
    widx = out_sb[SB_WIDX+:9];
    fnum = out_sb[SB_FNUM+:8];
    if (widx >= LANE_WORDS || fnum >= LLM_MOD) begin
      fail($sformatf("sideband out of range: word %0d frame %0d", widx, fnum));
      bad_words++;
      return;
    end
    estimate = (start_pos + in_count) / LANE_WORDS;
    frame = estimate - ((estimate - fnum) % LLM_MOD + LLM_MOD) % LLM_MOD;
    pos = frame * LANE_WORDS + widx;
    if (last_aligned_pos >= 0 && pos != last_aligned_pos + 1) begin
      fail($sformatf("word grid jumped from %0d to %0d while aligned", last_aligned_pos, pos));
      bad_words++;
    end
    last_aligned_pos = pos;
    for (int b = 0; b < 40; b++) expected[319-8*b-:8] = frame_byte(frame, 40 * widx + b);
    checked_words++;
    if (out_data !== expected && slip_lane >= 0) begin
      int wrong_bytes = 0;
      bit other_wrong = 1'b0;
      for (int b = 0; b < 40; b++) begin
        if (out_data[319-8*b-:8] !== expected[319-8*b-:8]) begin
          if (physical_lane(frame, 40 * widx + b) == slip_lane) wrong_bytes++;
          else other_wrong = 1'b1;
        end
      end
      if (!other_wrong && slip_open) begin
        slip_bad_bytes += wrong_bytes;
        expected = out_data;
      end
    end
    if (out_data !== expected) begin
      diff_bits = $countones(out_data ^ expected);
      if ((mode == "ecc" || mode == "eccwait") && diff_bits == 2 && double_hits == 0) begin
        double_hits++;
      end else begin
        bad_words++;
        if (bad_words < 8)
          fail($sformatf("frame %0d word %0d: got %h expected %h", frame, widx, out_data, expected
               ));
      end
    end

    // latency from the first lane word of the group, zero skew only
    if (mode == "zero") begin
      longint first = frame * LANE_WORDS + 8 * (widx / 8) - start_pos;
      if (first >= 0 && first < MAX_WORDS && cycle - cycle_at[first] > latency_max) begin
        latency_max = cycle - cycle_at[first];
      end
    end
  endtask

  // physical lane that carries a frame byte
  function automatic int physical_lane(longint frame, int index);
    int increment = index / 16;
    int logical = (increment % 20 + int'(frame % 20)) % 20;
    for (int lane = 0; lane < LANES; lane++) if (lane_logical[lane] == logical) return lane;
    return -1;
  endfunction

  // input count at which the next lane FAS after count from ends on any lane
  function automatic longint next_fas_due(longint from);
    longint due = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      longint pos = start_pos + from - lane_skew[lane];
      longint frame = (pos >= 0) ? pos / LANE_WORDS : 0;
      while (frame % 20 != lane_logical[lane] || frame * LANE_WORDS + 2 < pos) frame++;
      if (due < 0 || frame * LANE_WORDS + 2 + lane_skew[lane] - start_pos < due)
        due = frame * LANE_WORDS + 2 + lane_skew[lane] - start_pos;
    end
    return due;
  endfunction

  // input count at which the next FAS after count from ends on one lane
  function automatic longint lane_fas_due(int lane, longint from);
    longint pos = start_pos + from - lane_skew[lane];
    longint frame = (pos >= 0) ? pos / LANE_WORDS : 0;
    while (frame % 20 != lane_logical[lane] || frame * LANE_WORDS + 2 < pos) frame++;
    return frame * LANE_WORDS + 2 + lane_skew[lane] - start_pos;
  endfunction

  // random channel
  task automatic random_channel(int skew_span, bit exact_span, bit bit_offsets);
    int order[LANES];
    for (int lane = 0; lane < LANES; lane++) order[lane] = lane;
    order.shuffle();
    for (int lane = 0; lane < LANES; lane++) begin
      lane_logical[lane] = order[lane];
      lane_skew[lane] = (skew_span > 0) ? $urandom_range(skew_span, 0) : 0;
      lane_bitoff[lane] = bit_offsets ? $urandom_range(15, 0) : 0;
    end
    if (exact_span) begin
      int low = $urandom_range(LANES - 1, 0);
      int high = (low + 1 + $urandom_range(LANES - 2, 0)) % LANES;
      lane_skew[low]  = 0;
      lane_skew[high] = skew_span;
    end
  endtask

  task automatic report_channel();
    string line = "";
    for (int lane = 0; lane < LANES; lane++) begin
      line = {
        line,
        $sformatf(
            " %0d:L%0d/s%0d/b%0d", lane, lane_logical[lane], lane_skew[lane], lane_bitoff[lane]
        )
      };
    end
    $display("channel%s", line);
  endtask

  // The driving tasks are methods of a class, because the coverage build copies a module task
  // into every call, and the tests call them dozens of times.
  class line_driver;
    // drive the line
    task drive(bit valid);
      in_valid <= valid;
      if (valid) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [15:0] word;
          if (prbs_mode) begin
            word = prbs_step(lane);
            if (lane == 7 && in_count == prbs_flip_at) word[4] = ~word[4];
          end else if (cut_active || lane_cut[lane]) begin
            word = $urandom;
          end else begin
            word = physical_word(lane, in_count);
          end
          in_data[16*lane+:16] <= word;
        end
        if (in_count < MAX_WORDS) cycle_at[in_count] = cycle;
        in_count++;
      end
    endtask

    // Back-to-back calls leave no gap, and idle ends a burst before a wait.
    task run_words(longint words);
      longint target = in_count + words;
      while (in_count < target) begin
        @(posedge clk);
        drive(($urandom % 100) < valid_percent);
      end
    endtask

    task idle();
      @(posedge clk);
      in_valid <= 1'b0;
    endtask

    // wait for words to leave aligned again
    task wait_output_aligned(int frames, output bit ok);
      longint limit = in_count + longint'(frames) * LANE_WORDS;
      ok = 1'b0;
      while (in_count < limit) begin
        run_words(1);
        if (out_lalign) begin
          ok = 1'b1;
          break;
        end
      end
    endtask

    task wait_aligned(int frames, output bit ok);
      longint limit = in_count + longint'(frames) * LANE_WORDS;
      ok = 1'b0;
      while (in_count < limit) begin
        run_words(1);
        if (lane_align) begin
          ok = 1'b1;
          break;
        end
      end
    endtask

    // Wait for the group to drop its alignment and take it again, or for every
    // lane to relock in place while the group stays aligned.
    task wait_realigned(int frames, output bit ok);
      longint limit = in_count + longint'(frames) * LANE_WORDS;
      int slips_before = slips;
      bit dropped = !lane_align;
      ok = 1'b0;
      while (in_count < limit) begin
        run_words(1);
        if (!lane_align) dropped = 1'b1;
        if (lane_align && (dropped || slips - slips_before >= LANES)) begin
          ok = 1'b1;
          break;
        end
      end
    endtask

    task restart_check();
      idle();
      repeat (20) @(posedge clk);
      last_aligned_pos = -1;
      checked_words = 0;
      check_on = 1'b1;
    endtask
  endclass

  line_driver stimulus = new();

  initial begin
    bit ok;
    longint return_count;
    if (!$value$plusargs("MODE=%s", mode)) mode = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("VALID=%d", valid_percent)) valid_percent = 82;
    if (!$value$plusargs("FRAMES=%d", check_frames)) check_frames = 6;

    // long enough for the frame number of the write position to pass 239 and wrap
    if (mode == "wrap") check_frames = 250;
    void'($urandom(seed));
    in_count = 0;
    out_count = 0;
    in_mark = 0;
    out_mark = 0;
    cycle = 0;
    last_aligned_pos = -1;
    cut_active = 1'b0;
    prbs_mode = 1'b0;
    prbs_flip_at = -1;
    check_on = 1'b1;
    fas_error_first = -1;
    fas_error_bits = 0;
    out_lalign = 1'b0;
    hold_forbidden = 1'b0;
    slip_lane = -1;
    slip_open = 1'b0;
    slip_bad_bytes = 0;
    align_drops = 0;
    idle_cycles = 0;
    align_last = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    inj_single = 1'b0;
    inj_double = 1'b0;
    start_pos = longint'($urandom_range(LLM_MOD - 1, 0)) * LANE_WORDS +
        $urandom_range(LANE_WORDS - 1, 0);
    if ($value$plusargs("START=%d", start_frame)) start_pos = longint'(start_frame) * LANE_WORDS;
    for (int lane = 0; lane < LANES; lane++)
    prbs_state[lane] = 31'h7FFF_FFFF ^ (lane * 31'h01234567);
    foreach (lane_cut[lane]) lane_cut[lane] = 1'b0;
    settle_misses = 0;

    case (mode)
      "random": random_channel($urandom_range(SKEW_MAX, 0), 1'b0, 1'b1);
      "limit": random_channel(SKEW_MAX, 1'b1, 1'b0);
      "settlemiss": random_channel(SKEW_MAX - 3, 1'b0, 1'b0);
      "beyond": random_channel(SKEW_MAX + 1, 1'b1, 1'b0);
      "excursion": random_channel(SKEW_MAX + 1, 1'b1, 1'b0);
      "slipback", "slipfwd", "slips", "slipsidle", "overflow":
      random_channel($urandom_range(110, 10), 1'b1, 1'b1);
      "cutjoin": random_channel(0, 1'b0, 1'b1);
      "jump": random_channel($urandom_range(100, 0), 1'b0, 1'b1);
      "zero": random_channel(0, 1'b0, 1'b0);
      default: random_channel($urandom_range(SKEW_MAX, 0), 1'b0, 1'b1);
    endcase
    if (mode == "prbs") prbs_mode = 1'b1;

    // the most delayed lane on physical lane 0, whose RAM the overflow run reaches by name
    if (mode == "overflow") begin
      int late;
      int top;
      late = 0;
      for (int lane = 1; lane < LANES; lane++) if (lane_skew[lane] > lane_skew[late]) late = lane;
      top = lane_skew[late];
      lane_skew[late] = lane_skew[0];
      lane_skew[0] = top;
    end
    $display("mode %s seed %0d valid %0d percent start %0d", mode, seed, valid_percent, start_pos);
    report_channel();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Insertions before lane alignment wait for it, one word each.
    if (mode == "eccwait") begin
      stimulus.run_words(LANE_WORDS);
      stimulus.idle();
      @(posedge clk) inj_single <= 1'b1;
      @(posedge clk) inj_single <= 1'b0;
      stimulus.run_words(3 * LANE_WORDS);
      stimulus.idle();
      @(posedge clk) inj_double <= 1'b1;
      @(posedge clk) inj_double <= 1'b0;
    end

    if (mode == "prbs") begin
      prbs_flip_at = 3000;
      stimulus.run_words(6000);
      stimulus.idle();
      repeat (20) @(posedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        if (prbs_errors[lane] != ((lane == 7) ? 3 : 0)) begin
          fail($sformatf("lane %0d counted %0d PRBS errors", lane, prbs_errors[lane]));
        end
      end
      $display("PRBS errors on lane 7: %0d", prbs_errors[7]);
    end else if (mode == "beyond") begin
      stimulus.run_words(45 * LANE_WORDS);
      stimulus.idle();
      repeat (50) @(posedge clk);
      if (ever_aligned) fail($sformatf("lane_align was set with skew %0d", SKEW_MAX + 1));
      if (ever_lalign)
        fail($sformatf("output words claimed alignment with skew %0d", SKEW_MAX + 1));
      if (skew_errors == 0) fail($sformatf("no skew error with skew %0d", SKEW_MAX + 1));
      $display("skew errors %0d, lanes locked %b", skew_errors, lane_lock);
    end else if (mode == "settlemiss") begin
      int late;
      int next;
      longint late_due;
      longint next_due;
      longint settled_at;
      bit dropped;

      // The most delayed lane slips back past the read pointer, 3 words to the skew limit, and
      // its relock realigns the group. The lane with the next FAS sits at skew 0, so that FAS
      // comes 288 words after the relock, the least any two FAS can be apart, and it is spoiled.
      // This brings a FAS miss as close as we could to the window in which the lock unit holds
      // the new alignment back. Either way the group must end aligned with every word right.
      late = LANES - 1;
      for (int lane = 0; lane < LANES; lane++)
      if (lane_logical[lane] == (lane_logical[late] + 1) % 20) next = lane;
      lane_skew[late] = SKEW_MAX - 3;
      lane_skew[next] = 0;
      report_channel();
      stimulus.wait_aligned(23, ok);
      if (!ok) fail("no alignment within 23 frames");
      stimulus.run_words(LANE_WORDS);
      check_on = 1'b0;
      lane_skew[late] += 3;
      late_due = lane_fas_due(late, in_count);
      next_due = lane_fas_due(next, late_due);
      $display("lane %0d slips back 3 words, its FAS at %0d, lane %0d loses the FAS at %0d", late,
               late_due, next, next_due);
      dropped = 1'b0;
      settled_at = -1;
      while (in_count < next_due - 6) begin
        stimulus.run_words(1);
        if (!lane_align) dropped = 1'b1;
      end
      lane_cut[next] = 1'b1;
      stimulus.run_words(8);
      lane_cut[next] = 1'b0;
      while (in_count < next_due + 3 * LANE_WORDS) begin
        stimulus.run_words(1);
        if (!lane_align) dropped = 1'b1;
        if (dropped && lane_align && settled_at < 0) settled_at = in_count;
      end
      if (!dropped) fail("the slip past the read pointer did not realign the group");
      if (settled_at < 0) fail("no alignment within 3 frames of the spoiled FAS");
      $display("aligned again %0d words after the spoiled FAS, %0d FAS misses in the settle window",
               settled_at - next_due, settle_misses);
      check_on = 1'b1;
      stimulus.restart_check();
      stimulus.run_words(check_frames * LANE_WORDS);
      stimulus.idle();
      repeat (60) @(posedge clk);
      if (checked_words < (check_frames - 1) * LANE_WORDS)
        fail($sformatf("only %0d aligned words checked", checked_words));
      if (!lane_align) fail("alignment lost");
      if (skew_errors != 0) fail($sformatf("%0d skew errors", skew_errors));
    end else if (mode == "slips" || mode == "slipsidle") begin
      int lane;
      int slip_total;
      int expected_drops;
      bit marked;
      if (!$value$plusargs("SLIPS=%d", slip_total)) slip_total = 4;
      stimulus.wait_aligned(23, ok);
      if (!ok) fail("no alignment within 23 frames");
      stimulus.run_words(LANE_WORDS);

      // The most delayed lane slips back one word and forward again in turn, each slip taken at
      // the lane's next FAS. Our own model of the rule says which slips realign the group: a slip
      // while an earlier one is still marked, with no idle cycle in between, does, and a
      // realignment clears the mark.
      for (int other = 1; other < LANES; other++)
      if (lane_skew[other] > lane_skew[lane]) lane = other;
      slip_lane = lane;
      marked = 1'b0;
      expected_drops = 0;
      for (int slip = 1; slip <= slip_total; slip++) begin
        longint slip_count;
        longint due;
        longint idles_start;
        longint idles_clear;
        longint idles_all;
        int drops_before;
        int skew_before;
        int slips_before;
        bit realign;

        // one idle cycle well clear of both relocks
        idles_start = idle_cycles;
        if (mode == "slipsidle" && slip > 1) begin
          stimulus.run_words(LANE_WORDS);
          stimulus.idle();
        end
        drops_before = align_drops;
        skew_before = skew_errors;
        slips_before = slips;
        slip_count = in_count;
        slip_bad_bytes = 0;
        slip_open = 1'b1;
        lane_skew[lane] += (slip % 2 == 1) ? 1 : -1;
        due = lane_fas_due(lane, in_count);
        while (in_count < due - 200) stimulus.run_words(1);
        idles_clear = idle_cycles - idles_start;
        while (in_count < due + READ_DELAY + 200) stimulus.run_words(1);
        slip_open = 1'b0;
        while (in_count < due + 1500) stimulus.run_words(1);
        idles_all = idle_cycles - idles_start;
        if (marked && idles_clear == 0 && idles_all != 0)
          fail($sformatf("slip %0d: idle cycles close to a relock make the rule ambiguous", slip));

        realign = marked && idles_clear == 0;
        marked  = !realign;
        if (realign) expected_drops++;
        $display("slip %0d %s on lane %0d, FAS at %0d, %0d idle cycles before it, realign %0b",
                 slip, (slip % 2 == 1) ? "back" : "forward", lane, due, idles_clear, realign);
        if (slips - slips_before != 1)
          fail($sformatf("slip %0d: %0d slip events", slip, slips - slips_before));
        if (align_drops - drops_before != (realign ? 1 : 0))
          fail($sformatf("slip %0d: alignment dropped %0d times", slip, align_drops - drops_before
               ));
        if (skew_errors - skew_before != (realign ? 1 : 0))
          fail($sformatf("slip %0d: %0d skew errors", slip, skew_errors - skew_before));
        if (!lane_align)
          fail($sformatf("slip %0d: not aligned again 1500 words after the FAS", slip));
        if (slip_bad_bytes > 2 * (due + READ_DELAY + 200 - slip_count))
          fail($sformatf("slip %0d: %0d wrong bytes on lane %0d", slip, slip_bad_bytes, lane));
      end
      check_on = 1'b1;
      stimulus.run_words(check_frames * LANE_WORDS);
      stimulus.idle();
      repeat (60) @(posedge clk);
      if (checked_words < (check_frames - 1) * LANE_WORDS)
        fail($sformatf("only %0d aligned words checked", checked_words));
      if (!lane_align) fail("alignment lost");
      if (slips != slip_total) fail($sformatf("%0d slip events for %0d slips", slips, slip_total));
      if (skew_errors != expected_drops || align_drops != expected_drops)
        fail($sformatf(
             "%0d skew errors and %0d realignments, %0d expected",
             skew_errors,
             align_drops,
             expected_drops
             ));
      $display("%0d slips, %0d realignments", slips, align_drops);
    end else if (mode == "overflow") begin
      int drops_before;
      bit dropped;

      // A write of lane 0 is dropped and its RAM flags the overflow in the next cycle, as the
      // wrapper does when a write buffer is full. Lane 0 is the most delayed lane, so the lost word
      // is read two words later. We drop the last lane word of a group of 8, the only one whose
      // group is read before the alignment loss reaches the read side. It must never leave aligned,
      // and the group must realign with one skew error. The lane checker's own overflow assertion
      // is switched off for this run.
      stimulus.wait_aligned(23, ok);
      if (!ok) fail("no alignment within 23 frames");
      stimulus.run_words(2 * LANE_WORDS);
      $assertoff(0, dut.u_kd_lrx_sva.a_no_overflow);
      drops_before = align_drops;
      // the bit aligner gives a lane word one word after it arrives, so this drops lane word 7
      while ((start_pos + in_count - lane_skew[0]) % 8 != 0) begin
        @(posedge clk);
        stimulus.drive(1'b1);
      end
      repeat (3) begin
        @(posedge clk);
        stimulus.drive(1'b1);
      end
      @(negedge clk);
      if (!dut.u_deskew.g_lane[0].write_s2) fail("lane 0 does not write");
      force dut.u_deskew.g_lane[0].u_ram.wr_en = 1'b0;
      @(posedge clk);
      stimulus.drive(1'b1);
      @(negedge clk);
      release dut.u_deskew.g_lane[0].u_ram.wr_en;
      force dut.u_deskew.g_lane[0].u_ram.overflow = 1'b1;
      @(posedge clk);
      stimulus.drive(1'b1);
      @(negedge clk);
      release dut.u_deskew.g_lane[0].u_ram.overflow;
      $display("write of lane 0 dropped at input word %0d", in_count);
      dropped = 1'b0;
      for (int word = 0; word < 4; word++) begin
        stimulus.run_words(1);
        if (!lane_align) dropped = 1'b1;
      end
      if (!dropped) fail("alignment kept after an overflow");
      stimulus.wait_aligned(23, ok);
      if (!ok) fail("no realignment within 23 frames of the overflow");
      if (align_drops - drops_before != 1)
        fail($sformatf("alignment dropped %0d times", align_drops - drops_before));
      if (skew_errors != 1) fail($sformatf("%0d skew errors after one overflow", skew_errors));
      stimulus.run_words(check_frames * LANE_WORDS);
      stimulus.idle();
      repeat (60) @(posedge clk);
      if (checked_words < (check_frames - 1) * LANE_WORDS)
        fail($sformatf("only %0d aligned words checked", checked_words));
      if (!lane_align) fail("alignment lost");
      $display("overflow: realigned, %0d skew error", skew_errors);
    end else if (mode == "excursion") begin
      int late;
      late = 0;
      for (int lane = 1; lane < LANES; lane++) if (lane_skew[lane] > lane_skew[late]) late = lane;
      stimulus.run_words(45 * LANE_WORDS);
      if (ever_aligned) fail($sformatf("lane_align was set with skew %0d", SKEW_MAX + 1));
      if (skew_errors != 1) fail($sformatf("%0d skew errors in one excursion", skew_errors));

      // back to the limit, then one word beyond it again
      lane_skew[late] -= 1;
      $display("lane %0d moves ahead by one word to a skew of %0d", late, SKEW_MAX);
      stimulus.wait_aligned(45, ok);
      if (!ok) fail("no alignment within 45 frames at the skew limit");
      if (skew_errors != 1)
        fail($sformatf("%0d skew errors after the first excursion", skew_errors));
      stimulus.run_words(2 * LANE_WORDS);
      // its words are wrong until its next FAS
      check_on = 1'b0;
      lane_skew[late] += 1;
      $display("lane %0d slips back by one word to a skew of %0d", late, SKEW_MAX + 1);
      stimulus.run_words(45 * LANE_WORDS);
      stimulus.idle();
      repeat (50) @(posedge clk);
      if (lane_align) fail($sformatf("lane_align kept with skew %0d", SKEW_MAX + 1));
      if (skew_errors != 2) fail($sformatf("%0d skew errors in two excursions", skew_errors));
      $display("skew errors %0d over two excursions", skew_errors);
    end else begin
      stimulus.wait_aligned(23, ok);
      if (!ok) begin
        fail($sformatf("no alignment within 23 frames, lanes locked %b", lane_lock));
      end else begin
        $display("aligned after %0d lane words (%0d frames)", in_count, in_count / LANE_WORDS);
      end
      if (mode == "eccwait") begin
        stimulus.run_words(2 * LANE_WORDS);
      end
      if (mode == "ecc") begin
        stimulus.run_words(LANE_WORDS);
        stimulus.idle();
        @(posedge clk) inj_single <= 1'b1;
        @(posedge clk) inj_single <= 1'b0;
        stimulus.run_words(LANE_WORDS);
        stimulus.idle();
        @(posedge clk) inj_double <= 1'b1;
        @(posedge clk) inj_double <= 1'b0;
      end
      if (mode == "cut" || mode == "cutsame") begin
        // A cut late in the write position's frame count makes the relock measure lane ages
        // across its wrap.
        if (!$value$plusargs("CUT_FRAME=%d", cut_frame)) cut_frame = 0;
        if (longint'(cut_frame) * LANE_WORDS > in_count + 2 * LANE_WORDS)
          stimulus.run_words(longint'(cut_frame) * LANE_WORDS - in_count);
        else stimulus.run_words(2 * LANE_WORDS);
        check_on   = 1'b0;
        cut_active = 1'b1;
        stimulus.run_words($urandom_range(25 * LANE_WORDS, 5 * LANE_WORDS));
        if (mode == "cut") begin
          random_channel($urandom_range(SKEW_MAX, 0), 1'b0, 1'b1);
        end else begin
          // same lane order, every lane on a new bit offset and shifted
          int shift;
          shift = $urandom_range(60, 1);
          for (int lane = 0; lane < LANES; lane++) begin
            lane_skew[lane]   = lane_skew[lane] / 2 + shift;
            lane_bitoff[lane] = (lane_bitoff[lane] + $urandom_range(15, 1)) % 16;
          end
        end
        $display("lanes return after %0d lane words", in_count);
        report_channel();
        cut_active   = 1'b0;
        return_count = in_count;
        stimulus.wait_realigned(21, ok);
        if (!ok) begin
          fail("no realignment within 21 frames of the return");
        end else begin
          $display("realigned %0d lane words after the return", in_count - return_count);
        end
        stimulus.restart_check();
      end
      if (mode == "cutkeep" || mode == "prov") begin
        bit dropped;
        longint held;
        dropped = 1'b0;
        stimulus.run_words(LANE_WORDS);
        check_on = 1'b0;
        cut_active = 1'b1;

        // From the first lane FAS missed in the cut, words may leave aligned
        // only for the grace and the read delay, and prov checks that.
        held = next_fas_due(in_count) + PROV_GRACE + READ_DELAY;
        return_count = in_count + $urandom_range(25 * LANE_WORDS, 5 * LANE_WORDS);
        while (in_count < return_count) begin
          stimulus.run_words(1);
          if (!lane_align) dropped = 1'b1;
          if (mode == "prov" && in_count == held) begin
            last_aligned_pos = -1;
            check_on = 1'b1;
          end
        end
        cut_active = 1'b0;
        $display("lanes return unchanged after %0d lane words, aligned words held from %0d",
                 in_count, held);
        // the flywheel carries lanes that come back in place
        stimulus.wait_output_aligned(2, ok);
        if (!ok) fail("no aligned words within 2 frames of the return");
        if (dropped || !lane_align) fail("alignment lost over a cut with unchanged lanes");
        $display("words aligned again %0d lane words after the return", in_count - return_count);
        stimulus.restart_check();
      end
      if (mode == "cutjoin") begin
        stimulus.run_words(2 * LANE_WORDS);
        check_on   = 1'b0;
        cut_active = 1'b1;
        stimulus.run_words($urandom_range(8 * LANE_WORDS, 3 * LANE_WORDS));

        // Every lane comes back 20 words earlier. The lanes that missed their
        // FAS in the cut relock there in place, while a lane that has not
        // missed yet still holds its old place and must not feed the group.
        for (int lane = 0; lane < LANES; lane++) lane_skew[lane] -= 20;
        $display("lanes return 20 lane words earlier after %0d lane words", in_count);
        report_channel();
        cut_active = 1'b0;
        last_aligned_pos = -1;
        check_on = 1'b1;
        return_count = in_count;
        stimulus.wait_realigned(22, ok);
        if (!ok) begin
          fail("no realignment within 22 frames of the return");
        end else begin
          $display("realigned %0d lane words after the return", in_count - return_count);
        end
        stimulus.restart_check();
      end
      if (mode == "jump") begin
        longint first_due;
        longint held;
        stimulus.run_words(LANE_WORDS);
        check_on = 1'b0;

        // A gap in the line takes 20 words from every lane at once, a cut too
        // short to cost a FAS. The first lane to reach its FAS relocks, and
        // the second one shows the cut, after which no lane that still holds
        // its old place may feed the group.
        start_pos += 20;
        first_due = next_fas_due(in_count);
        held = next_fas_due(first_due + 8) + PROV_GRACE + READ_DELAY;
        $display("every lane jumps 20 words at %0d, aligned words held from %0d", in_count, held);
        return_count = in_count;
        while (in_count < held) stimulus.run_words(1);
        last_aligned_pos = -1;
        check_on = 1'b1;
        stimulus.wait_output_aligned(22, ok);
        if (!ok) fail("no aligned words within 22 frames of the jump");
        if (!lane_align) fail("alignment lost on a jump inside the buffer");
        $display("words aligned again %0d lane words after the jump", in_count - return_count);
        stimulus.restart_check();
      end
      if (mode == "slipback" || mode == "slipfwd") begin
        int lane;
        bit dropped;
        longint slip_count;
        lane = 0;
        dropped = 1'b0;
        stimulus.run_words(LANE_WORDS);
        hold_forbidden = 1'b1;

        // the most delayed lane slips back, or the most advanced one forward
        for (int other = 1; other < LANES; other++) begin
          if ((mode == "slipback") ? (lane_skew[other] > lane_skew[lane]) :
              (lane_skew[other] < lane_skew[lane]))
            lane = other;
        end
        slip_lane = lane;
        slip_open = 1'b1;
        lane_skew[lane] += (mode == "slipback") ? 1 : -1;
        $display("lane %0d slips %s by one word", lane, (mode == "slipback") ? "back" : "forward");
        slip_count = in_count;
        while (slips == 0 && in_count < slip_count + 21 * LANE_WORDS) begin
          stimulus.run_words(1);
          if (!lane_align) dropped = 1'b1;
        end
        return_count = in_count;
        stimulus.run_words(READ_DELAY + 60);
        slip_open = 1'b0;
        if (slips != 1) fail($sformatf("%0d slips reported", slips));
        if (dropped || !lane_align) fail("alignment lost on a one-word slip");
        if (slip_bad_bytes > 2 * (return_count - slip_count + 16))
          fail($sformatf(
               "%0d wrong bytes on the slipped lane over %0d lane words",
               slip_bad_bytes,
               return_count - slip_count
               ));
        $display("relocked %0d lane words after the slip, %0d wrong bytes on lane %0d",
                 return_count - slip_count, slip_bad_bytes, lane);
      end
      if (mode == "slip") begin
        int lane;
        bit dropped;
        lane = 0;
        dropped = 1'b0;
        stimulus.run_words(LANE_WORDS);
        check_on = 1'b0;

        // the most delayed lane moves ahead, which keeps it inside the window
        for (int other = 1; other < LANES; other++) begin
          if (lane_skew[other] > lane_skew[lane]) lane = other;
        end
        lane_skew[lane] -= 3;
        lane_bitoff[lane] = (lane_bitoff[lane] + 5) % 16;
        $display("lane %0d moves ahead by 3 words and 5 bits", lane);
        return_count = in_count;
        while (slips == 0 && in_count < return_count + 21 * LANE_WORDS) begin
          stimulus.run_words(1);
          if (!lane_align) dropped = 1'b1;
        end
        if (slips != 1) fail($sformatf("%0d slips reported", slips));
        if (dropped) fail("alignment lost on a slip inside the window");
        $display("relocked %0d lane words after the slip", in_count - return_count);
        stimulus.run_words(2 * LANE_WORDS);
        stimulus.restart_check();
      end
      if (mode == "reset") begin
        stimulus.run_words(LANE_WORDS + $urandom_range(LANE_WORDS, 0));
        check_on = 1'b0;
        @(negedge clk) rst_n = 1'b0;
        stimulus.run_words($urandom_range(20, 3));
        stimulus.idle();
        @(negedge clk) rst_n = 1'b1;
        $display("reset in mid-traffic, released after %0d lane words", in_count);
        in_mark = in_count;
        out_mark = out_count;
        return_count = in_count;
        stimulus.wait_aligned(21, ok);
        if (!ok) fail("no alignment within 21 frames of the reset");
        stimulus.restart_check();
      end
      if (mode == "fas4" || mode == "fas5") begin
        int lane;
        bit dropped;
        dropped = 1'b0;
        fas_error_bits = (mode == "fas4") ? 4 : 5;
        fas_error_first = (start_pos + in_count) / LANE_WORDS + 2;
        for (lane = 0; lane < LANES; lane++) begin
          if (lane_logical[lane] == fas_error_first % 20) break;
        end
        $display("%0d bit errors in the FAS of frames %0d, %0d and %0d on lane %0d", fas_error_bits,
                 fas_error_first, fas_error_first + 20, fas_error_first + 40, lane);
        while (in_count < (fas_error_first + 42) * LANE_WORDS - start_pos) begin
          stimulus.run_words(1);
          if (!lane_lock[lane] || !lane_align) dropped = 1'b1;
        end
        if (mode == "fas4" && dropped) fail("lock lost with four bit errors in the FAS");
        if (mode == "fas5") begin
          if (!dropped) fail("lock kept with five bit errors in three FAS");
          check_on = 1'b0;
          return_count = in_count;
          stimulus.wait_realigned(21, ok);
          if (!ok) fail("no realignment within 21 frames after the errored FAS");
          stimulus.restart_check();
        end
      end
      stimulus.run_words(check_frames * LANE_WORDS);
      stimulus.idle();
      repeat (60) @(posedge clk);
      if (checked_words < (check_frames - 1) * LANE_WORDS) begin
        fail($sformatf("only %0d aligned words checked", checked_words));
      end
      if (!lane_align || lane_lock != {LANES{1'b1}})
        fail($sformatf("lock lost: align %b lanes %b", lane_align, lane_lock));
      if (mode != "cut" && mode != "cutsame" && skew_errors != 0)
        fail($sformatf("%0d skew errors", skew_errors));
      if (mode == "ecc" || mode == "eccwait") begin
        if (ecc_corr != 1 || ecc_uncorr != 1) begin
          fail($sformatf(
               "ECC events: corrected %0d, uncorrectable %0d, expected one each",
               ecc_corr,
               ecc_uncorr
               ));
        end
        if (double_hits != 1)
          fail($sformatf("the double error reached %0d output words", double_hits));
      end else if (ecc_corr != 0 || ecc_uncorr != 0) begin
        fail($sformatf("ECC events on a clean buffer: %0d, %0d", ecc_corr, ecc_uncorr));
      end
      if (mode == "zero") begin
        $display("latency %0d cycles", latency_max);
        if (latency_max > LATENCY_LIMIT || latency_max == 0)
          fail($sformatf("latency %0d cycles", latency_max));
      end
    end

    if (out_count - out_mark != in_count - in_mark) begin
      fail($sformatf("%0d words in, %0d out", in_count - in_mark, out_count - out_mark));
    end
    if (bad_words != 0 || bad_zero != 0)
      fail($sformatf("%0d bad words, %0d nonzero unaligned", bad_words, bad_zero));
    $display("words in %0d out %0d checked %0d bad %0d slips %0d skew errors %0d", in_count,
             out_count, checked_words, bad_words, slips, skew_errors);
    if (errors == 0) begin
      $display("KD-PASS tb_lrx %s seed %0d", mode, seed);
    end else begin
      $error("tb_lrx %s seed %0d: %0d errors", mode, seed, errors);
    end
    $finish;
  end

endmodule
