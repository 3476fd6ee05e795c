// Datapath reset hold, security delay buffer errors, lane slips and skew excursions

  // client frames that differ from their source, side 0 at B's client, side 1 at A's
  bit capture_on[2] = '{0, 0};
  int capture_stream[2] = '{0, 1};
  kd_frame captured[2][$];
  int captured_ais[2] = '{0, 0};
  int foreign_frames[2] = '{0, 0};

  function automatic int differing_words(const ref byte unsigned a[], const ref byte unsigned b[],
                                         output int first);
    int count = 0;
    first = -1;
    for (int w = 0; w < FRAME_WORDS; w++)
    for (int j = 0; j < WORD_BYTES; j++)
    if (a[w*WORD_BYTES+j] != b[w*WORD_BYTES+j]) begin
      if (first < 0) first = w;
      count++;
      break;
    end
    return count;
  endfunction

  // a word whose serial bytes were hit takes the serial after the last good one
  function automatic void check_captured(input int side, const ref byte unsigned rx[],
                                         inout int last);
    kd_store store = get_stream(capture_stream[side]);
    byte unsigned expected[];
    int serial = get_serial(rx);
    int first;
    kd_frame copy;
    if (is_filled(rx, 8'hFF)) begin
      captured_ais[side]++;
      return;
    end
    if (rx[STREAM_POS] == 8'hA0 + 1 - capture_stream[side]) begin
      foreign_frames[side]++;
      return;
    end
    if (rx[STREAM_POS] == 8'hA0 + capture_stream[side] && store.frames.exists(serial)) begin
      last = serial;
    end else if (last >= 0 && store.frames.exists(last + 1)) begin
      last++;
      serial = last;
    end else begin
      return;
    end
    expected_rx(store.frames[serial].b, expected);
    if (differing_words(rx, expected, first) > 0) begin
      copy = new();
      copy.b = new[FRAME_BYTES] (rx);
      copy.serial = serial;
      captured[side].push_back(copy);
    end
  endfunction

  task automatic capture_client(input int side);
    byte unsigned rx[];
    int widx = -1;
    int last = -1;
    rx = new[FRAME_BYTES];
    forever begin
      @(posedge tb_otne.clk);
      if (!(side ? tb_otne.a_rst_n : tb_otne.b_rst_n)) widx = -1;
      if (side ? tb_otne.a_client_rx_valid : tb_otne.b_client_rx_valid) begin
        if (side ? tb_otne.a_client_rx_sof : tb_otne.b_client_rx_sof) widx = 0;
        if (widx >= 0) begin
          put_word(rx, widx, side ? tb_otne.a_client_rx_data : tb_otne.b_client_rx_data);
          widx++;
          if (widx == FRAME_WORDS) begin
            widx = 0;
            if (capture_on[side]) check_captured(side, rx, last);
          end
        end
      end
    end
  endtask

  initial
    fork
      capture_client(0);
      capture_client(1);
    join_none

  // wait until a counter has moved past value, false on a time-out
  task automatic wait_counter(input bit is_a, input string name, input int unsigned value,
                              input int frames, output bit moved);
    longint since = tb_otne.cycle;
    int unsigned now;
    moved = 0;
    while (tb_otne.cycle - since < longint'(frames) * CYCLES_PER_FRAME) begin
      read_counter(is_a, name, now);
      if (now > value) begin
        moved = 1;
        return;
      end
      repeat (CYCLES_PER_FRAME / 4) @(posedge tb_otne.clk);
    end
  endtask

  task automatic apb_read(input bit is_a, input logic [11:0] addr, output logic [31:0] value);
    if (is_a) tb_otne.u_apb_a.read(addr, value);
    else tb_otne.u_apb_b.read(addr, value);
  endtask

  task automatic apb_write(input bit is_a, input logic [11:0] addr, input logic [31:0] value);
    if (is_a) tb_otne.u_apb_a.write(addr, value);
    else tb_otne.u_apb_b.write(addr, value);
  endtask

  // the sticky bit and the interrupt, then both cleared
  task automatic check_alarm(input bit is_a, input int alarm_bit, input bit want, input string what);
    logic [31:0] alarm;
    string name = is_a ? "A" : "B";
    apb_read(is_a, tb_otne.u_apb_a.ALARM, alarm);
    if (alarm[alarm_bit] != want)
      fail($sformatf("instance %s ALARM %08h after the %s, bit %0d should be %0d", name, alarm, what,
                     alarm_bit, want));
    if (want && (alarm_bit >= 24) && (is_a ? tb_otne.a_irq : tb_otne.b_irq) !== 1'b1)
      fail($sformatf("instance %s irq low after the %s with the bit enabled", name, what));
    apb_write(is_a, tb_otne.u_apb_a.ALARM, 32'hFFFFFFFF);
    apb_read(is_a, tb_otne.u_apb_a.ALARM, alarm);
    if ((is_a ? tb_otne.a_irq : tb_otne.b_irq) !== 1'b0 && alarm[27:24] == 0)
      fail($sformatf("instance %s irq still high with ALARM %08h after the clear", name, alarm));
  endtask

  // ---------------------------------------------------------------------------------------------
  // security delay buffer errors

  localparam string ECC_NAME[4] = '{"STX_ECC_CORR", "STX_ECC_UNCORR", "SRX_ECC_CORR", "SRX_ECC_UNCORR"};

  // transmit or receive buffer of one instance, single or double
  function automatic logic [31:0] ecc_inject_bits(input bit transmit, input bit double_error);
    return transmit ? (double_error ? tb_otne.u_apb_a.INJ_STX_ECC_DOUBLE : tb_otne.u_apb_a.INJ_STX_ECC_SINGLE) :
        (double_error ? tb_otne.u_apb_a.INJ_SRX_ECC_DOUBLE : tb_otne.u_apb_a.INJ_SRX_ECC_SINGLE);
  endfunction

  function automatic void expect_ecc_moves(input bit is_a, input int hit);
    for (int i = 0; i < 4; i++) expect_moved(is_a, ECC_NAME[i], i == hit, i == hit);
    for (int i = 0; i < 4; i++) expect_moved(!is_a, ECC_NAME[i], 0, 0);
  endfunction

  task automatic ecc_single(input bit is_a, input bit transmit);
    string what = $sformatf("single error in %s's %s buffer", is_a ? "A" : "B",
                            transmit ? "transmit" : "receive");
    int strict_ab = tb_otne.u_sb_ab.strict_frames;
    int strict_ba = tb_otne.u_sb_ba.strict_frames;
    take_baselines();
    if (is_a) tb_otne.u_apb_a.inject(ecc_inject_bits(transmit, 0));
    else tb_otne.u_apb_b.inject(ecc_inject_bits(transmit, 0));
    $display("%s injected at cycle %0d", what, tb_otne.cycle);
    repeat (4 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    read_moves();
    expect_ecc_moves(is_a, transmit ? 0 : 2);
    for (int n = 0; n < 2; n++) begin
      expect_moved(n, "VERD_MISMATCH", 0, 0);
      expect_moved(n, "VERD_LOST", 0, 0);
    end
    check_alarm(is_a, transmit ? 24 : 26, 1, what);
    if (!tb_otne.u_sb_ab.strict || !tb_otne.u_sb_ba.strict ||
        tb_otne.u_sb_ab.strict_frames <= strict_ab || tb_otne.u_sb_ba.strict_frames <= strict_ba)
      fail($sformatf("client streams not exact after the %s", what));
  endtask

  // An uncorrectable word fails its SMF. The affected stream runs lossy from the injection to the
  // first pass after the failed verdict, and its client frames are kept for the word check.
  task automatic ecc_double(input bit is_a, input bit transmit, input bit both_bits);
    string what = $sformatf("double error%s in %s's %s buffer", both_bits ? " from both bits" : "",
                            is_a ? "A" : "B", transmit ? "transmit" : "receive");
    logic [31:0] bits = ecc_inject_bits(transmit, 1) | (both_bits ? ecc_inject_bits(transmit, 0) : 0);
    int side = (is_a == transmit) ? 0 : 1;
    bit receiver_a = side == 1;
    int model_fail_before;
    int monitor_errors_before;
    int ais_before = captured_ais[side];
    int unsigned mismatch;
    int unsigned pass;
    int model_fails;
    bit moved;
    longint hit;
    take_baselines();
    model_fail_before = side ? tb_otne.u_mon_b.model_verdicts.sum() - tb_otne.u_mon_b.model_verdicts[0] :
        tb_otne.u_mon_a.model_verdicts.sum() - tb_otne.u_mon_a.model_verdicts[0];
    monitor_errors_before = side ? tb_otne.u_mon_b.errors : tb_otne.u_mon_a.errors;
    captured[side].delete();
    capture_on[side] = 1;
    if (side) tb_otne.u_sb_ba.disarm();
    else tb_otne.u_sb_ab.disarm();
    if (transmit) begin
      if (side) tb_otne.u_mon_b.disarm();
      else tb_otne.u_mon_a.disarm();
      if (side) tb_otne.u_mon_b.lck_words_allowed = 1;
      else tb_otne.u_mon_a.lck_words_allowed = 1;
    end
    read_counter(receiver_a, "VERD_MISMATCH", mismatch);

    if (is_a) tb_otne.u_apb_a.inject(bits);
    else tb_otne.u_apb_b.inject(bits);
    hit = tb_otne.cycle;
    $display("%s injected at cycle %0d", what, hit);

    // failed verdict, then the next pass closes the loss window
    wait_counter(receiver_a, "VERD_MISMATCH", mismatch, 48, moved);
    if (!moved) fail($sformatf("no mismatch verdict within 48 frames of the %s", what));
    read_counter(receiver_a, "VERD_PASS", pass);
    wait_counter(receiver_a, "VERD_PASS", pass, 48, moved);
    if (!moved) fail($sformatf("no passing verdict after the failed one for the %s", what));
    if (side) begin
      tb_otne.u_sb_ba.arm_strict();
      tb_otne.u_mon_b.arm_strict();
    end else begin
      tb_otne.u_sb_ab.arm_strict();
      tb_otne.u_mon_a.arm_strict();
    end
    repeat (6 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    capture_on[side] = 0;
    if (!(side ? tb_otne.u_sb_ba.strict : tb_otne.u_sb_ab.strict))
      fail($sformatf("client not exact 6 frames after the pass that followed the %s", what));

    read_moves();
    expect_ecc_moves(is_a, transmit ? 1 : 3);
    expect_moved(receiver_a, "VERD_MISMATCH", 1, 1);
    expect_moved(receiver_a, "VERD_LOST", 0, 0);
    expect_moved(receiver_a, "VERD_REPLAY", 0, 0);
    expect_moved(receiver_a, "VERD_NOKEY", 0, 0);
    expect_moved(!receiver_a, "VERD_MISMATCH", 0, 0);
    check_alarm(is_a, transmit ? 25 : 27, 1, what);

    // the model's receiver sees the zero tag of a transmit error on the line, and nothing of a
    // receive error, so the design fails exactly one SMF more than the model in that case
    model_fails = (side ? tb_otne.u_mon_b.model_verdicts.sum() - tb_otne.u_mon_b.model_verdicts[0] :
        tb_otne.u_mon_a.model_verdicts.sum() - tb_otne.u_mon_a.model_verdicts[0]) - model_fail_before;
    if (model_fails != (transmit ? 1 : 0))
      fail($sformatf("the model's receiver failed %0d SMFs after the %s, expected %0d", model_fails,
                     what, transmit ? 1 : 0));

    // the line monitor must have taken the LCK word, checked as 55, or the zero tag of its SMF
    if (transmit && (side ? tb_otne.u_mon_b.lck_words_allowed : tb_otne.u_mon_a.lck_words_allowed) != 0)
      fail($sformatf("the line showed no ODU-LCK word and no zero tag after the %s", what));
    tb_otne.u_mon_a.lck_words_allowed = 0;
    tb_otne.u_mon_b.lck_words_allowed = 0;
    if ((side ? tb_otne.u_mon_b.errors : tb_otne.u_mon_a.errors) != monitor_errors_before)
      fail($sformatf("the line differed from the model after the %s", what));

    check_bad_word(side, transmit, what);
    $display("%s: %0d ODU-AIS frames at the client after the failed verdict", what,
             captured_ais[side] - ais_before);
    if (captured_ais[side] - ais_before < 8)
      fail($sformatf("only %0d ODU-AIS frames after the failed verdict of the %s",
                     captured_ais[side] - ais_before, what));
  endtask

  // The one wrong word at the client. On receive it is the ODU-AIS pattern with the security
  // overhead zero and row 1 columns 1-14 as usual. On transmit the word left as ODU-LCK, so its
  // overhead columns reach the far client as 55 and its payload is decrypted LCK.
  task automatic check_bad_word(input int side, input bit transmit, input string what);
    kd_store store = get_stream(capture_stream[side]);
    byte unsigned expected[];
    int first;
    int words;
    int bad = 0;
    if (captured[side].size() == 0) begin
      $display("%s: no client word differs, so the word hit was in the FEC area", what);
      return;
    end
    if (captured[side].size() > 1)
      fail($sformatf("%0d client frames differ after the %s, expected one", captured[side].size(),
                     what));
    expected_rx(store.frames[captured[side][0].serial].b, expected);
    words = differing_words(captured[side][0].b, expected, first);
    $display("%s: client frame serial %0d differs in %0d word(s), first word %0d: %s", what,
             captured[side][0].serial, words, first,
             hex_bytes(captured[side][0].b, first * WORD_BYTES, WORD_BYTES));
    if (words != 1) fail($sformatf("%0d words differ at the client after the %s, expected one",
                                   words, what));
    for (int j = 0; j < WORD_BYTES; j++) begin
      int pos = first * WORD_BYTES + j;
      int rb = pos % ROW_BYTES;
      byte unsigned want = expected[pos];
      bit known = 1;
      if (pos < 14 || rb >= 3824 || is_soh(pos)) want = expected[pos];
      else if (!transmit) want = 8'hFF;
      else if (!is_payload(pos)) want = 8'h55;
      else known = 0;
      if (known && captured[side][0].b[pos] != want) bad++;
    end
    if (bad > 0)
      fail($sformatf("%0d bytes of word %0d at the client do not follow the %s rule after the %s",
                     bad, first, transmit ? "ODU-LCK" : "ODU-AIS", what));
  endtask

  task automatic sec_ecc();
    logic [31:0] enable = 32'h0F00_0000;
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.IRQ_EN, enable);
    tb_otne.u_apb_b.write(tb_otne.u_apb_b.IRQ_EN, enable);
    for (int n = 0; n < 4; n++) ecc_single(n[0], n[1]);
    for (int n = 0; n < 4; n++) begin
      ecc_double(n[0], n[1], 0);
      repeat (4 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    end

    // both bits of one direction together act as one double error
    ecc_double(0, 0, 1);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.IRQ_EN, 0);
    tb_otne.u_apb_b.write(tb_otne.u_apb_b.IRQ_EN, 0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // lane slips and skew excursions

  // slips land this many lane words ahead of the lane's FAS, so the FEC corrects the wrong words
  localparam int SLIP_LEAD = 24;

  function automatic int lane_skew(input bit a_to_b, input int lane);
    return a_to_b ? tb_otne.u_ch_ab.skew[lane] : tb_otne.u_ch_ba.skew[lane];
  endfunction

  function automatic int lane_logical(input bit a_to_b, input int lane);
    return a_to_b ? tb_otne.u_ch_ab.perm[lane] : tb_otne.u_ch_ba.perm[lane];
  endfunction

  // wait for the input word that puts the lane's next FAS lead words behind the slip
  task automatic wait_ahead_of_fas(input bit a_to_b, input int lane, input int lead);
    int logical = lane_logical(a_to_b, lane);
    int count;
    while (!((a_to_b ? tb_otne.u_ch_ab.in_frame_number : tb_otne.u_ch_ba.in_frame_number) % LANES ==
             logical && (a_to_b ? tb_otne.u_ch_ab.in_word : tb_otne.u_ch_ba.in_word) inside {[2 : 20]}))
    @(posedge tb_otne.clk);
    count = 20 * FRAME_WORDS - (a_to_b ? tb_otne.u_ch_ab.in_word : tb_otne.u_ch_ba.in_word) +
        lane_skew(a_to_b, lane) - lead;
    while (count > 0) begin
      @(posedge tb_otne.clk);
      if (a_to_b ? tb_otne.a_line_tx_valid : tb_otne.b_line_tx_valid) count--;
    end
  endtask

  // a random lane, or the most delayed one, which the read margin must cover
  function automatic int pick_lane(input bit a_to_b, input bit most_delayed, input int words);
    int lane = 0;
    if (most_delayed) begin
      for (int p = 1; p < LANES; p++)
      if (lane_skew(a_to_b, p) > lane_skew(a_to_b, lane)) lane = p;
    end else begin
      do lane = $urandom_range(LANES - 1); while (words < 0 && lane_skew(a_to_b, lane) < 1);
    end
    return lane;
  endfunction

  task automatic lane_slip(input bit a_to_b, input int words, input bit most_delayed);
    bit receiver_a = !a_to_b;
    string what;
    int lane;
    int strict_frames = a_to_b ? tb_otne.u_sb_ab.strict_frames : tb_otne.u_sb_ba.strict_frames;
    logic [31:0] status;
    int unaligned = 0;
    lane = pick_lane(a_to_b, most_delayed, words);
    what = $sformatf("slip of %0d lane word on %s physical lane %0d (logical %0d, skew %0d)", words,
                     a_to_b ? "A to B" : "B to A", lane, lane_logical(a_to_b, lane),
                     lane_skew(a_to_b, lane));
    take_baselines();
    apb_write(receiver_a, tb_otne.u_apb_a.ALARM, 32'hFFFFFFFF);
    wait_ahead_of_fas(a_to_b, lane, SLIP_LEAD);
    if (a_to_b) tb_otne.u_ch_ab.word_slip(lane, words);
    else tb_otne.u_ch_ba.word_slip(lane, words);
    $display("%s at cycle %0d", what, tb_otne.cycle);

    // lane alignment holds throughout
    for (int n = 0; n < 40; n++) begin
      repeat (CYCLES_PER_FRAME / 10) @(posedge tb_otne.clk);
      apb_read(receiver_a, tb_otne.u_apb_a.STATUS, status);
      if (!status[0] || status[2:1] != 0) unaligned++;
    end
    if (unaligned > 0)
      fail($sformatf("%0d of 40 polls after the %s saw no lane alignment, OOF or LOF", unaligned,
                     what));
    read_moves();
    apb_read(receiver_a, tb_otne.u_apb_a.ALARM, status);
    if (status[2:0] != 0 || status[10])
      fail($sformatf("ALARM %08h after the %s, no alignment loss, OOF, LOF or skew error expected",
                     status, what));
    expect_moved(receiver_a, "LANE_SLIP", 1, 1);
    expect_moved(receiver_a, "SKEW_ERR", 0, 0);
    expect_moved(receiver_a, "FEC_UNCORR", 0, 0);
    expect_moved(receiver_a, "VERD_MISMATCH", 0, 0);
    expect_moved(receiver_a, "VERD_LOST", 0, 0);
    check_alarm(receiver_a, 11, 1, what);
    if (!(a_to_b ? tb_otne.u_sb_ab.strict : tb_otne.u_sb_ba.strict) ||
        (a_to_b ? tb_otne.u_sb_ab.strict_frames : tb_otne.u_sb_ba.strict_frames) <= strict_frames)
      fail($sformatf("client stream not exact after the %s", what));
  endtask

  task automatic lane_slips();
    lane_slip(1, 1, 1);
    lane_slip(1, -1, 0);
    lane_slip(0, 1, 0);
    lane_slip(0, -1, 0);
    lane_slip(0, 1, 1);
  endtask

  // one lane of A to B moved beyond the limit for 60 frames, so every lane sees three FAS
  task automatic skew_excursion(input int number);
    int lane = $urandom_range(LANES - 1);
    int old = tb_otne.u_ch_ab.skew[lane];
    int low = 1 << 30;
    int span;
    int aligned_late = 0;
    logic [31:0] status;
    longint back;
    for (int p = 0; p < LANES; p++) if (p != lane && tb_otne.u_ch_ab.skew[p] < low) low = tb_otne.u_ch_ab.skew[p];
    span = 121 + $urandom_range(10);
    take_baselines();
    tb_otne.u_apb_b.write(tb_otne.u_apb_b.ALARM, 32'hFFFFFFFF);
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_b.disarm();
    tb_otne.u_ch_ab.skew[lane] = low + span;
    $display("skew excursion %0d: lane %0d from skew %0d to %0d, %0d lane words behind the least delayed other lane, cycle %0d",
             number, lane, old, low + span, span, tb_otne.cycle);
    for (int n = 0; n < 60; n++) begin
      repeat (CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      if (n >= 30) begin
        tb_otne.u_apb_b.read(tb_otne.u_apb_b.STATUS, status);
        if (status[0]) aligned_late++;
      end
    end
    if (aligned_late > 0)
      fail($sformatf("B aligned in %0d of 30 polls late in skew excursion %0d", aligned_late, number));
    tb_otne.u_ch_ab.skew[lane] = old;
    back = tb_otne.cycle;
    close_window_ab(back, 96, $sformatf("end of skew excursion %0d", number));
    read_moves();
    expect_moved(0, "SKEW_ERR", 1, 1);
    check_alarm(0, 10, 1, $sformatf("skew excursion %0d", number));
  endtask

  // ---------------------------------------------------------------------------------------------
  // datapath reset with a configuration other than the reset values

  longint release_cycle;
  longint pclk_edge_cycle[8];
  longint first_line_valid;
  longint first_client_valid;
  bit valid_in_reset;

  // A's outputs from the reset on, and the clk cycle of each pclk edge after the release
  task automatic watch_a(input bit management);
    first_line_valid = -1;
    first_client_valid = -1;
    valid_in_reset = 0;
    foreach (pclk_edge_cycle[e]) pclk_edge_cycle[e] = -1;
    fork
      begin
        bit was_reset = 0;
        while (first_line_valid < 0 || first_client_valid < 0) begin
          @(posedge tb_otne.clk);
          if (!tb_otne.a_rst_n) begin
            if (was_reset && (tb_otne.a_line_tx_valid || tb_otne.a_client_rx_valid))
              valid_in_reset = 1;
            was_reset = 1;
          end else if (was_reset) begin
            if (tb_otne.a_line_tx_valid && first_line_valid < 0) first_line_valid = tb_otne.cycle;
            if (tb_otne.a_client_rx_valid && first_client_valid < 0)
              first_client_valid = tb_otne.cycle;
          end
        end
      end
    join_none
  endtask

  // Release a reset of A just after a pclk edge (edge 0), with one APB transfer whose setup is
  // on edge 0, so it completes on edge 2 counted from the release.
  task automatic release_with_access(input bit management, input bit write, input logic [11:0] addr,
                                     input logic [31:0] wdata, output logic [31:0] rdata,
                                     output bit err);
    @(posedge tb_otne.pclk);
    fork
      tb_otne.u_apb_a.transfer(write, addr, wdata, rdata, err);
      begin
        @(posedge tb_otne.pclk);
        #1000;
        if (management) tb_otne.a_management_reset <= 1'b0;
        else tb_otne.a_datapath_reset <= 1'b0;
        #1;
        release_cycle = tb_otne.cycle;
        for (int e = 1; e < 8; e++) begin
          @(posedge tb_otne.pclk);
          pclk_edge_cycle[e] = tb_otne.cycle;
        end
      end
    join_any
  endtask

  // From just before the earliest landing A's inputs carry nothing for a while. A word given during the hold
  // is ignored, and every output word comes from an input word, so nothing may leave A before
  // the inputs resume.
  longint starve_end;

  task automatic starve_a_after_hold(input int cycles);
    starve_end = -1;
    wait (pclk_edge_cycle[3] >= 0);
    repeat (2) @(posedge tb_otne.clk);

    // on the falling edge before the earliest landing, so that no flop and no checker sees the
    // change at a rising edge
    @(negedge tb_otne.clk);
    force tb_otne.a_client_tx_valid = 1'b0;
    force tb_otne.a_line_rx_valid = 1'b0;
    repeat (cycles) @(negedge tb_otne.clk);
    release tb_otne.a_client_tx_valid;
    release tb_otne.a_line_rx_valid;
    starve_end = tb_otne.cycle;
  endtask

  task automatic assert_reset_a(input bit management);
    @(posedge tb_otne.clk);
    if (management) tb_otne.a_management_reset <= 1'b1;
    else tb_otne.a_datapath_reset <= 1'b1;
    repeat (6) @(posedge tb_otne.pclk);
  endtask

  // nothing left A before the handoff could land, on the third clk edge after pclk edge 3
  task automatic check_silent_hold(input string what);
    longint earliest;
    wait (pclk_edge_cycle[4] >= 0);
    earliest = pclk_edge_cycle[3] + 3;
    while ((first_line_valid < 0 || first_client_valid < 0) &&
           tb_otne.cycle - release_cycle < 4 * CYCLES_PER_FRAME)
    @(posedge tb_otne.clk);
    $display("%s: released at cycle %0d, pclk edges 1-4 at %0d %0d %0d %0d, first line word %0d, first client word %0d",
             what, release_cycle, pclk_edge_cycle[1], pclk_edge_cycle[2], pclk_edge_cycle[3],
             pclk_edge_cycle[4], first_line_valid, first_client_valid);
    if (valid_in_reset) fail($sformatf("A's outputs were valid during the %s", what));
    if (first_line_valid >= 0 && first_line_valid < earliest)
      fail($sformatf("line_tx_valid at cycle %0d after the %s, before the handoff could land (%0d)",
                     first_line_valid, what, earliest));
    if (first_client_valid >= 0 && first_client_valid < earliest)
      fail($sformatf("client_rx_valid at cycle %0d after the %s, before the handoff could land (%0d)",
                     first_client_valid, what, earliest));
  endtask

  task automatic disarm_all();
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_mon_a.disarm();
    tb_otne.u_mon_b.disarm();
  endtask

  // First reset: near-end loopback at A, which then takes its own stream under its own key
  task automatic reset_with_loopback(input int lof_set, input int lom_set);
    longint unsigned restart = start_ab + 64'h1_0000_0000;
    logic [31:0] ctrl = ctrl_base | (tx_slot_ab << tb_otne.u_apb_a.CTRL_TX_SLOT) |
        (1 << tb_otne.u_apb_a.CTRL_LPBK_NE);
    logic [31:0] lof_thr = {16'($urandom_range(2, 6)), 16'(lof_set)};
    logic [31:0] lom_thr = {16'($urandom_range(2, 6)), 16'(lom_set)};
    logic [31:0] value;
    bit err;
    int lck;
    int frames;
    int errors_before;

    tb_otne.u_apb_a.write(tb_otne.u_apb_a.LOF_THR, lof_thr);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.LOM_THR, lom_thr);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.RX_AID, aid_ab);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl);
    tb_otne.u_apb_a.wait_status(32'h1 << tb_otne.u_apb_a.ST_CFG_BUSY, 0, 1000, "CFG_BUSY clear");
    disarm_all();
    tb_otne.u_sb_ba.stream = 0;
    tb_otne.u_sb_ba.last_serial = -1;
    capture_stream[1] = 0;
    repeat (4 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);

    // reset, with STATUS read in the first pclk cycle after the release
    watch_a(0);
    assert_reset_a(0);
    tb_otne.u_mon_a.prev_tag_state = 0;
    foreign_frames[1] = 0;
    capture_on[1] = 1;
    errors_before = tb_otne.u_mon_a.errors;
    fork
      starve_a_after_hold(600);
    join_none
    release_with_access(0, 0, tb_otne.u_apb_a.STATUS, 0, value, err);
    $display("datapath reset 1: STATUS read in the first pclk cycle after the release gives %08h, pslverr %0d",
             value, err);
    if (err || value[tb_otne.u_apb_a.ST_DP_READY] || !value[tb_otne.u_apb_a.ST_CFG_BUSY] ||
        value[19:0] != 0)
      fail($sformatf("STATUS %08h pslverr %0d in the first pclk cycle after the datapath reset, expected DP_READY clear, CFG_BUSY set, datapath fields zero",
                     value, err));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.CTRL, value);
    if (value != ctrl) fail($sformatf("CTRL reads %08h after the datapath reset, %08h written", value, ctrl));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.LOF_THR, value);
    if (value != lof_thr) fail($sformatf("LOF_THR reads %08h after the datapath reset", value));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.LOM_THR, value);
    if (value != lom_thr) fail($sformatf("LOM_THR reads %08h after the datapath reset", value));
    check_silent_hold("datapath reset 1");
    wait (starve_end >= 0);
    $display("datapath reset 1: inputs of A idle from the earliest landing to cycle %0d, first line word %0d, first client word %0d",
             starve_end, first_line_valid, first_client_valid);
    if (first_line_valid >= 0 && first_line_valid <= starve_end ||
        first_client_valid >= 0 && first_client_valid <= starve_end)
      fail("A's outputs carried words given during the hold of datapath reset 1");

    // secure mode with both slots empty: ODU-LCK, never payload in clear
    lck = tb_otne.u_mon_a.lck_frames;
    frames = tb_otne.u_mon_a.frames_seen;
    repeat (40 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    $display("A's line after datapath reset 1, before any key: %0d frames, %0d ODU-LCK",
             tb_otne.u_mon_a.frames_seen - frames, tb_otne.u_mon_a.lck_frames - lck);
    if (tb_otne.u_mon_a.lck_frames - lck < 16)
      fail($sformatf("only %0d ODU-LCK frames on A's line in 40 frames with no key in secure mode",
                     tb_otne.u_mon_a.lck_frames - lck));
    if (tb_otne.u_mon_a.errors != errors_before)
      fail("A's line carried something other than ODU-LCK or ciphertext after the datapath reset");

    // keys again: A's own stream must come back exact at A's client
    tb_otne.u_mon_a.set_key(tx_slot_ab, key_ab, restart);
    tb_otne.u_apb_a.load_key(0, tx_slot_ab, key_ab, restart);
    tb_otne.u_apb_a.load_key(1, tx_slot_ab, key_ab, restart - 1);
    tb_otne.u_sb_ba.arm_strict();
    repeat (64 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    $display("A's client in near-end loopback: %0d exact frames of its own stream, %0d of B's stream since the reset",
             tb_otne.u_sb_ba.strict_frames, foreign_frames[1]);
    if (!tb_otne.u_sb_ba.strict || tb_otne.u_sb_ba.strict_frames < 16)
      fail($sformatf("A's client has %0d exact frames of its own stream in near-end loopback",
                     tb_otne.u_sb_ba.strict_frames));
    if (foreign_frames[1] != 0)
      fail($sformatf("A's client got %0d frames of B's stream after the datapath reset, with near-end loopback set",
                     foreign_frames[1]));
    capture_on[1] = 0;

    // back to B's stream
    tb_otne.u_sb_ba.disarm();
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.RX_AID, aid_ba);
    tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl & ~(32'h1 << tb_otne.u_apb_a.CTRL_LPBK_NE));
    tb_otne.u_apb_a.load_key(1, tx_slot_ba, key_ba, start_ba - 1);
    tb_otne.u_sb_ba.stream = 1;
    tb_otne.u_sb_ba.last_serial = -1;
    capture_stream[1] = 1;
    wait_link_up(200);
  endtask

  // valid words into A's line side and out of its client side over a window, which should match
  task automatic count_words_a(input longint from, input int cycles);
    int words_in = 0;
    int words_out = 0;
    while (tb_otne.cycle < from) @(posedge tb_otne.clk);
    repeat (cycles) begin
      @(posedge tb_otne.clk);
      words_in += tb_otne.a_line_rx_valid;
      words_out += tb_otne.a_client_rx_valid;
    end
    $display("A out of frame after the reset: %0d line words in, %0d client words out in %0d cycles",
             words_in, words_out, cycles);
    if (words_out > words_in + words_in / 20 || words_out < words_in - words_in / 20)
      fail($sformatf("A gave %0d client words for %0d line words while out of frame after the reset",
                     words_out, words_in));
  endtask

  // frames from since until A's STATUS shows LOF, -1 when it does not within limit frames
  task automatic time_lof_a(input longint since, input int limit, output real frames);
    logic [31:0] value;
    frames = -1;
    while (tb_otne.cycle - since < longint'(limit) * CYCLES_PER_FRAME) begin
      tb_otne.u_apb_a.read(tb_otne.u_apb_a.STATUS, value);
      if (value[tb_otne.u_apb_a.ST_LOF]) begin
        frames = real'(tb_otne.cycle - since) / CYCLES_PER_FRAME;
        return;
      end
    end
  endtask

  // Second reset: B to A cut first while A runs, which takes five errored FAS to OOF and LOF_SET
  // frame starts more to LOF, the first errored FAS coming up to a frame after the cut. The cut
  // stays across the reset, so A is out of frame from the end of the hold and LOF comes no
  // earlier than LOF_SET frame starts after it, or five later if OOF must be declared again.
  task automatic reset_with_cut(input int lof_set);
    longint unsigned restart = start_ab + 64'h2_0000_0000;
    logic [31:0] value;
    bit err;
    real lof_running;
    real lof_frames;
    longint cut;
    disarm_all();
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ba.set_cut(p, 1);
    cut = tb_otne.cycle;
    time_lof_a(cut, lof_set + 16, lof_running);
    $display("LOF at A %.2f frames after a cut of every B to A lane while running, LOF_SET %0d",
             lof_running, lof_set);
    if (lof_running < lof_set + 4 || lof_running > lof_set + 6.5)
      fail($sformatf("LOF at A %.2f frames after a cut while running, LOF_SET is %0d",
                     lof_running, lof_set));
    watch_a(0);
    assert_reset_a(0);
    tb_otne.u_mon_a.prev_tag_state = 0;
    release_with_access(0, 0, tb_otne.u_apb_a.CNT_BASE, 0, value, err);
    $display("datapath reset 2: counter read in the first pclk cycle after the release gives %08h, pslverr %0d",
             value, err);
    if (!err || value != 0)
      fail($sformatf("counter read in the first pclk cycle after the datapath reset gave %08h, pslverr %0d",
                     value, err));
    fork
      count_words_a(release_cycle + 2 * CYCLES_PER_FRAME, 8 * CYCLES_PER_FRAME);
    join_none
    time_lof_a(release_cycle, lof_set + 12, lof_frames);
    check_silent_hold("datapath reset 2");
    $display("datapath reset 2: LOF at A %.2f frames after the release, LOF_SET %0d", lof_frames,
             lof_set);
    if (lof_frames < lof_set - 0.5 || lof_frames > lof_set + 5 + 1.5)
      fail($sformatf("LOF at A %.2f frames after the datapath reset, LOF_SET is %0d", lof_frames,
                     lof_set));
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ba.set_cut(p, 0);
    reload_a(restart);
    wait_link_up(200);
  endtask

  // Management reset: the first access is refused, then the registers read their reset values and
  // the datapath runs on with the set it has, so both clients stay exact.
  task automatic management_reset_first_access();
    logic [31:0] value;
    bit err;
    int strict_ab = tb_otne.u_sb_ab.strict_frames;
    int strict_ba = tb_otne.u_sb_ba.strict_frames;
    assert_reset_a(1);
    release_with_access(1, 0, tb_otne.u_apb_a.ID, 0, value, err);
    $display("management reset: ID read in the first pclk cycle after the release gives %08h, pslverr %0d",
             value, err);
    if (!err || value != 0)
      fail($sformatf("ID read in the first pclk cycle after the management reset gave %08h, pslverr %0d",
                     value, err));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.CTRL, value);
    if (value != 32'h00000004) fail($sformatf("CTRL reads %08h after the management reset", value));
    tb_otne.u_apb_a.read(tb_otne.u_apb_a.LOF_THR, value);
    if (value != 32'h0A080A08) fail($sformatf("LOF_THR reads %08h after the management reset", value));
    repeat (16 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
    if (!tb_otne.u_sb_ab.strict || !tb_otne.u_sb_ba.strict ||
        tb_otne.u_sb_ab.strict_frames <= strict_ab || tb_otne.u_sb_ba.strict_frames <= strict_ba)
      fail("client streams not exact across the management reset");
  endtask

  task automatic dreset_config();
    int lof_set = $urandom_range(12, 20);
    int lom_set = $urandom_range(12, 20);
    reset_with_loopback(lof_set, lom_set);
    reset_with_cut(lof_set);
    open_window();
    management_reset_first_access();
  endtask

  task automatic run_release_test();
    open_window();
    case (test)
      "dreset-config": dreset_config();
      "sec-ecc": sec_ecc();
      "lane-slip": lane_slips();
      "skew-excursion": begin
        skew_excursion(1);
        skew_excursion(2);
      end
      default: fail($sformatf("no release test named %s", test));
    endcase
    repeat (8 * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask
