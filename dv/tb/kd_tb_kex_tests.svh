  // Key-exchange channel runs: messages and a key rotation, replays, faults, resets

  // the last message each direction delivered, as the far end's software read it
  byte unsigned kex_last_read[2][$];
  real kex_visible_frames[2] = '{-1.0, -1.0};

  `include "kd_tb_kex_apb.svh"

  function automatic bit kex_owns(input string name);
    return name inside {"kex-messages", "kex-replay", "kex-faults", "kex-resets"};
  endfunction

  function automatic int kex_errors();
    return get_kex_dir(0).errors + get_kex_dir(1).errors;
  endfunction

  task automatic kex_frames(input int frames);
    repeat (frames * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
  endtask

  // wait for a fill slot at one end, so that no data-port write is refused
  task automatic kex_wait_fill(input bit is_a);
    kex_wait_status(is_a, KEX_ST_FILL, 1, 20000, "a fill slot");
  endtask

  // the transmitter of one end idle: nothing queued and nothing on the wire
  task automatic kex_wait_tx_idle(input bit from_a);
    kex_wait_on_line(from_a, 600);
  endtask

  // wait until the line parser of one direction is inside a frame with at least this many bytes
  task automatic kex_wait_in_frame(input bit from_a, input int bytes);
    kd_kex_dir d = get_kex_dir(end_of(from_a));
    longint limit = tb_otne.cycle + 400 * CYCLES_PER_FRAME;
    while (kd_m_kex_rx_frame_bytes(d.line_rx) < bytes) begin
      if (tb_otne.cycle > limit) begin
        fail($sformatf("%s: no frame of %0d bytes on the line", d.name, bytes));
        return;
      end
      @(posedge tb_otne.clk);
    end
  endtask

  // a message with nothing else queued, and the frames from its closing flag to RX_READY far away
  task automatic kex_visibility(input bit from_a);
    int far = end_of(!from_a);
    kd_kex_msg m = kex_message(from_a, 16, PAY_RANDOM);
    logic [31:0] status;
    longint ready_cycle = -1;
    longint limit;
    kex_wait_tx_idle(from_a);
    kex_wait_tx_idle(!from_a);
    kex_auto_read[far] = 0;
    kex_send_ok(from_a, m);
    limit = tb_otne.cycle + 60 * CYCLES_PER_FRAME;
    while (tb_otne.cycle < limit) begin
      kex_status(!from_a, status);
      if (status[KEX_ST_RX_READY]) begin
        ready_cycle = tb_otne.cycle;
        break;
      end
    end
    kex_auto_read[far] = 1;
    if (ready_cycle < 0 || m.close_cycle < 0) begin
      fail($sformatf("%s: message not ready at the far end within 60 frames", from_a ? "A" : "B"));
      return;
    end
    kex_visible_frames[end_of(from_a)] = real'(ready_cycle - m.close_cycle) / CYCLES_PER_FRAME;
    $display("KD-KEX-VISIBLE %s to %s: RX_READY %.2f frames after the closing flag left %s",
             from_a ? "A" : "B", from_a ? "B" : "A", kex_visible_frames[end_of(from_a)],
             from_a ? "A" : "B");
    if (kex_visible_frames[end_of(from_a)] > 10.0)
      fail($sformatf("%s to %s: received message visible %.2f frames after its closing flag, limit 10",
                     from_a ? "A" : "B", from_a ? "B" : "A", kex_visible_frames[end_of(from_a)]));
  endtask

  // messages of the given lengths and kinds sent as fast as slots free, so the queue stays full
  task automatic kex_queue(input bit from_a, input int lengths[$], input int kinds[$]);
    foreach (lengths[i]) begin
      kex_wait_fill(from_a);
      kex_send_ok(from_a, kex_message(from_a, lengths[i], kinds[i]));
    end
  endtask

  // flags between messages queued back to back must be exactly one
  task automatic kex_check_gaps(input bit from_a, input int first_gap, input int want_at_least);
    kd_kex_dir d = get_kex_dir(end_of(from_a));
    int checked = 0;
    int hist[int];
    string text = "";
    for (int i = first_gap; i < d.gap_flags.size(); i++) begin
      if (!hist.exists(d.gap_flags[i])) hist[d.gap_flags[i]] = 0;
      hist[d.gap_flags[i]]++;
      if (!d.gap_queued[i]) continue;
      checked++;
      if (d.gap_flags[i] != 1)
        fail($sformatf("%s: %0d flags between two messages queued back to back", d.name,
                       d.gap_flags[i]));
    end
    foreach (hist[n]) text = {text, $sformatf(" %0d flag(s) x%0d", n, hist[n])};
    $display("KD-KEX-QUEUE %s: %0d gaps between queued messages checked,%s", d.name, checked,
             text);
    if (checked < want_at_least)
      fail($sformatf("%s: only %0d back-to-back gaps measured, %0d wanted", d.name, checked,
                     want_at_least));
  endtask

  // every message read at the far end equal to what was sent, and the line clean
  task automatic kex_final_checks();
    for (int dir = 0; dir < 2; dir++) begin
      kd_kex_dir d = get_kex_dir(dir);
      d.check_all_delivered();
      $display(
          "KD-KEX %s: %0d messages sent, %0d delivered, %0d good frames and %0d client frames on the line, line drops %0d",
          d.name, d.sent.size(), d.delivered_count, d.frames_ok, d.foreign_frames,
          d.line_drops.sum() - d.line_drops[KD_KEX_EV_FRAME]);
    end
  endtask

  // software reads of the transmit sequence number and the far floor
  task automatic kex_check_seq_floor(input bit from_a, input longint unsigned floor_want,
                                     input string when);
    longint unsigned seq;
    longint unsigned floor;
    kex_read64(from_a, KEX_TX_SEQ_LO, seq);
    kex_read64(!from_a, KEX_RX_FLOOR_LO, floor);
    if (seq != kex_next_seq[end_of(from_a)])
      fail($sformatf("%s: KEX_TX_SEQ %0h %s, expected %0h", from_a ? "A" : "B", seq, when,
                     kex_next_seq[end_of(from_a)]));
    if (floor != floor_want)
      fail($sformatf("%s: KEX_RX_FLOOR %0h %s, expected %0h", from_a ? "B" : "A", floor, when,
                     floor_want));
  endtask

  function automatic longint unsigned kex_last_delivered_seq(input bit from_a);
    kd_kex_dir d = get_kex_dir(end_of(from_a));
    longint unsigned seq = 0;
    foreach (d.sent[i]) if (d.sent[i].delivered) seq = d.sent[i].seq;
    return seq;
  endfunction

  // the traffic counters since the window opened: passing verdicts only, the channel changes no
  // tag and no BIP-8
  task automatic kex_traffic_clean();
    fork
      check_end(1);
      check_end(0);
    join
  endtask

  // ------------------------------------------------------------------------------------------
  // messages both ways, visibility, full queues, tag insertion, refusals, sequence exhaustion, and
  // traffic keys agreed over the channel

  task automatic kex_messages_test();
    int lengths_a[$] = '{17, 15, 16, 1, 255, 256};
    int kinds_a[$] = '{PAY_STUFFED, PAY_DENSE, PAY_STUFFED, PAY_DENSE, PAY_DENSE, PAY_RANDOM};
    int lengths_b[$] = '{16, 1, 15, 17, 256, 255};
    int kinds_b[$] = '{PAY_DENSE, PAY_STUFFED, PAY_STUFFED, PAY_DENSE, PAY_STUFFED, PAY_DENSE};
    int gaps_a;
    int gaps_b;
    kd_kex_msg m;
    bit refused;
    logic [31:0] unused;
    bit err;

    kex_start();
    kex_auto_read = '{1, 1};
    kex_reader(1);
    kex_reader(0);
    kex_frames(4);
    open_window();
    kex_baseline(1);
    kex_baseline(0);

    // one message each way alone, to time its arrival
    kex_visibility(1);
    kex_visibility(0);

    // every length both ways with the queue kept full
    gaps_a = get_kex_dir(0).gap_flags.size();
    gaps_b = get_kex_dir(1).gap_flags.size();
    fork
      kex_queue(1, lengths_a, kinds_a);
      kex_queue(0, lengths_b, kinds_b);
    join
    fork
      kex_wait_delivered(1, 400);
      kex_wait_delivered(0, 400);
    join
    kex_check_gaps(1, gaps_a, 2);
    kex_check_gaps(0, gaps_b, 2);

    // tag insertion at A: B drops exactly that message by its tag
    tb_otne.u_apb_a.inject(INJ_KEX_TAG);
    m = kex_message(1, 24, PAY_RANDOM);
    m.inject = 1;
    m.may_lose = 1;
    kex_send_ok(1, m);
    kex_send_ok(1, kex_message(1, 8, PAY_RANDOM));
    kex_wait_delivered(1, 60);
    if (m.delivered) fail("the message with the inserted tag error was delivered");

    // with every transmit slot queued or on the wire, data writes and sends are refused
    kex_wait_tx_idle(1);
    for (int i = 0; i < 4; i++) kex_send_ok(1, kex_message(1, 20, PAY_RANDOM));
    kex_transfer(1, 1, KEX_TX_DATA, 32'h01020304, unused, err);
    if (!err) fail("A: data-port write with every slot committed was taken");
    kex_transfer(1, 1, KEX_SEND, 4, unused, err);
    if (!err) fail("A: send with every slot committed was taken");

    // sends refused for their length, then one taken from the same fill slot
    kex_wait_fill(1);
    kex_write(1, KEX_TX_DATA, 32'hA1A2A3A4);
    kex_transfer(1, 1, KEX_SEND, 5, unused, err);
    if (!err) fail("A: send of 5 bytes after one data word was taken");
    kex_transfer(1, 1, KEX_SEND, 0, unused, err);
    if (!err) fail("A: send of length 0 was taken");
    kex_transfer(1, 1, KEX_SEND, 257, unused, err);
    if (!err) fail("A: send of length 257 was taken");
    m = kex_message(1, 4, PAY_RANDOM);
    m.data = '{8'hA1, 8'hA2, 8'hA3, 8'hA4};
    m.seq = kex_next_seq[0];
    m.key = kex_tx_key[0];
    m.id = kex_tx_id[0];
    kex_transfer(1, 1, KEX_SEND, (m.msg_type << KEX_SEND_TYPE) | 4, unused, err);
    if (err) fail("A: send of 4 bytes after one data word refused");
    else begin
      m.sent_cycle = tb_otne.cycle;
      kex_next_seq[0]++;
      get_kex_dir(0).add(m);
    end
    fork
      kex_wait_delivered(1, 200);
      kex_wait_delivered(0, 200);
    join

    // sequence number and floor as software reads them after traffic
    kex_check_seq_floor(1, kex_last_delivered_seq(1), "after traffic");
    kex_check_seq_floor(0, kex_last_delivered_seq(0), "after traffic");

    // traffic keys agreed over the channel and switched, inside the same checked window
    kex_rotation_rounds();

    // sequence exhaustion: two sends from 2^64 - 3, then refusal at all ones
    kex_wait_tx_idle(1);
    kex_load_pair(1, 64'hFFFF_FFFF_FFFF_FFFD, refused);
    if (refused) fail("A: channel transmit key load refused with the transmitter idle");
    kex_send_ok(1, kex_message(1, 3, PAY_RANDOM));
    kex_send_ok(1, kex_message(1, 5, PAY_RANDOM));
    m = kex_message(1, 6, PAY_RANDOM);
    kex_wait_fill(1);
    kex_submit(1, m, refused);
    if (!refused) fail("A: send with the sequence number at all ones was taken");
    kex_wait_delivered(1, 60);
    kex_check_seq_floor(1, 64'hFFFF_FFFF_FFFF_FFFE, "after exhaustion");

    // counters over the run, receive counts against the model's receiver
    kex_frames(4);
    kex_snapshot(1);
    kex_snapshot(0);
    $display("KD-KEX A counters:%s", kex_moves_text(1));
    $display("KD-KEX B counters:%s", kex_moves_text(0));
    kex_expect(1, KC_TX_SENT, get_kex_dir(0).sent.size(), get_kex_dir(0).sent.size(), "messages");
    kex_expect(0, KC_TX_SENT, get_kex_dir(1).sent.size(), get_kex_dir(1).sent.size(), "messages");
    kex_expect(1, KC_REFUSED, 6, 6, "refused writes and sends");
    kex_expect(0, KC_REFUSED, 0, 0, "refused writes and sends");
    kex_expect(0, KC_DROP_TAG, 1, 1, "inserted tag error");
    kex_expect(1, KC_DROP_TAG, 0, 0, "no tag error");
    kex_expect(1, KC_UNDERRUN, 0, 0, "underruns");
    kex_expect(0, KC_UNDERRUN, 0, 0, "underruns");
    kex_expect_far_model(1, "messages");
    kex_expect_far_model(0, "messages");
    kex_final_checks();
    kex_traffic_clean();
  endtask

  // ------------------------------------------------------------------------------------------
  // replays of recorded frames from A's client with A's channel transmitter off, at pclk 25 MHz

  // bytes queued as GCC words of A's client frames, flag first, flags to fill the last word
  task automatic kex_client_bytes(input bit from_a, input byte unsigned bytes[$]);
    kd_gcc_path path = get_gcc_path(end_of(from_a));
    bytes.push_front(8'h7E);
    bytes.push_back(8'h7E);
    while (bytes.size() % 4) bytes.push_back(8'h7E);
    for (int i = 0; i < bytes.size(); i += 4)
    path.send.push_back({bytes[i], bytes[i+1], bytes[i+2], bytes[i+3]});
  endtask

  task automatic kex_client_drain(input bit from_a);
    kd_gcc_path path = get_gcc_path(end_of(from_a));
    while (path.send.size() > 0) @(posedge tb_otne.clk);
    kex_frames(6);
  endtask

  // a new message under A's transmit key, encoded by the model, that A's transmitter never sends
  function automatic kd_kex_msg kex_crafted(input int len, output byte unsigned encoded[$]);
    kd_kex_msg m = kex_message(1, len, PAY_RANDOM);
    int n;
    m.seq = kex_next_seq[0];
    m.crafted = 1;
    kex_next_seq[0]++;
    for (int i = 0; i < 32; i++) kd_m_kex_put_key(i, m.key[255-8*i-:8]);
    for (int i = 0; i < len; i++) kd_m_kex_put(i, m.data[i]);
    n = kd_m_kex_encode(m.id, m.seq, m.msg_type, len, 0);
    encoded.delete();
    for (int i = 0; i < n; i++) encoded.push_back(kd_m_kex_get(i));
    return m;
  endfunction

  task automatic kex_dr29_frames();
    kd_kex_msg waiting;
    byte unsigned w_wait[$];
    byte unsigned frame[$];
    byte unsigned stream[$];
    kd_kex_dir d = get_kex_dir(0);
    bit got;

    kex_auto_read[1] = 0;
    waiting = kex_crafted(48, w_wait);
    d.add(waiting);
    kex_client_bytes(1, w_wait);
    kex_client_drain(1);

    // header of 40 bytes with 44 after it, then with 30; the FCS of each covers what is sent
    for (int pass = 0; pass < 2; pass++) begin
      int body = pass == 0 ? 44 : 30;
      int n;
      for (int i = 0; i < 12; i++) kd_m_kex_put(i, i == 2 ? 0 : i == 3 ? 40 : i == 0 ? 8'h33 : 8'h00);
      for (int i = 12; i < 12 + body + 16; i++) kd_m_kex_put(i, $urandom());
      begin
        int unsigned fcs = kd_m_kex_fcs(12 + body + 16);
        for (int k = 0; k < 4; k++) kd_m_kex_put(12 + body + 16 + k, fcs[8*k+:8]);
      end
      n = kd_m_kex_stuff(12 + body + 20);
      frame.delete();
      for (int i = 0; i < n; i++) frame.push_back(kd_m_kex_get(i));
      stream = {stream, frame};
      stream.push_back(8'h7E);
    end
    for (int i = 0; i < 300; i++) stream.push_back(i < 4 ? (i == 3 ? 8'h40 : 8'h00) : 8'h31 + i % 9);
    kex_client_bytes(1, stream);
    kex_client_drain(1);
    kex_frames(4);

    // the waiting message, read now, as sent
    kex_take(0, got);
    if (!got) fail("B: the message waiting through the bad frames is gone");
    kex_auto_read[1] = 1;
  endtask

  task automatic kex_replay_test();
    kd_kex_dir d = get_kex_dir(0);
    kd_kex_msg m1;
    kd_kex_msg m7;
    kd_kex_msg m8;
    byte unsigned w1[$];
    byte unsigned w7[$];
    byte unsigned w7_bad[$];
    byte unsigned w8[$];
    byte unsigned stream[$];
    int lengths[$];
    int kinds[$];
    int gaps_a;
    int gaps_b;
    bit refused;

    kex_start();
    kex_auto_read = '{1, 1};
    kex_reader(1);
    kex_reader(0);
    kex_frames(4);
    open_window();
    kex_baseline(1);
    kex_baseline(0);

    // full queues both ways at the lowest pclk, with data-port traffic at the full APB rate
    for (int i = 0; i < 5; i++) begin
      lengths.push_back(i % 2 ? 256 : 64);
      kinds.push_back(PAY_RANDOM);
    end
    gaps_a = get_kex_dir(0).gap_flags.size();
    gaps_b = get_kex_dir(1).gap_flags.size();
    fork
      kex_queue(1, lengths, kinds);
      kex_queue(0, lengths, kinds);
    join
    fork
      kex_wait_delivered(1, 700);
      kex_wait_delivered(0, 700);
    join
    kex_check_gaps(1, gaps_a, 3);
    kex_check_gaps(0, gaps_b, 3);
    kex_snapshot(1);
    kex_snapshot(0);
    kex_expect(1, KC_UNDERRUN, 0, 0, "underruns at 25 MHz");
    kex_expect(0, KC_UNDERRUN, 0, 0, "underruns at 25 MHz");

    // M1 from A's transmitter, recorded on the line
    kex_wait_tx_idle(1);
    m1 = kex_message(1, 20, PAY_RANDOM);
    kex_send_ok(1, m1);
    kex_wait_delivered(1, 60);
    w1 = m1.raw;
    void'(w1.pop_back());

    // A's transmitter off, so A's client bytes reach the line
    kex_enable(1, 0, 1);
    kex_frames(4);

    // M1 again before the later message
    kex_client_bytes(1, w1);
    kex_client_drain(1);

    // M7 spoilt and dropped by its FCS, M8 (256 bytes), M7 again right after M8's closing flag
    m7 = kex_crafted(1, w7);
    m7.may_lose = 1;
    m8 = kex_crafted(256, w8);
    d.add(m7);
    d.add(m8);
    w7_bad = w7;
    for (int i = w7_bad.size() - 1; i > 0; i--)
    if (!(w7_bad[i] inside {8'h7D, 8'h7E, 8'h7C, 8'h7F}) && w7_bad[i-1] != 8'h7D) begin
      w7_bad[i] ^= 8'h01;
      break;
    end
    stream = w7_bad;
    stream.push_back(8'h7E);
    stream = {stream, w8};
    stream.push_back(8'h7E);
    stream = {stream, w7};
    kex_client_bytes(1, stream);
    kex_client_drain(1);
    kex_wait_delivered(1, 60);

    // M8 and M1 again after the later message
    stream = w8;
    stream.push_back(8'h7E);
    stream = {stream, w1};
    kex_client_bytes(1, stream);
    kex_client_drain(1);
    kex_frames(40);

    // frames whose length disagrees with the header, and a 300-byte run without a flag, while a
    // message waits unread at B: each dropped by its length, the waiting message untouched
    kex_dr29_frames();

    // A's transmitter back, above every number used, and one more message
    kex_load_key(1, 0, kex_tx_key[0], kex_next_seq[0], refused);
    if (refused) fail("A: channel transmit key reload refused with the transmitter off and idle");
    kex_enable(1, 1, 1);
    kex_frames(4);
    kex_send_ok(1, kex_message(1, 12, PAY_RANDOM));
    kex_wait_delivered(1, 60);

    kex_snapshot(0);
    $display("KD-KEX B counters:%s", kex_moves_text(0));
    kex_expect(0, KC_DROP_REPLAY, 4, 4, "replays of M1 (twice), M7 and M8");
    kex_expect(0, KC_DROP_LEN, 3, 3, "a frame longer and one shorter than its header, a 300-byte run");
    kex_expect(0, KC_DROP_FCS, 1, 1, "the spoilt M7");
    kex_expect_far_model(1, "replays");
    if (!m8.delivered) fail("M8, sent from A's client, was not delivered");
    if (m7.delivered) fail("a replay of M7 was delivered");
    kex_final_checks();
    kex_traffic_clean();
  endtask

  // ------------------------------------------------------------------------------------------
  // line faults, a receiver that does not release, and slot RAM errors

  // one long message cut in its middle by an uncorrectable codeword over the GCC bytes
  task automatic kex_codeword_case();
    kd_kex_dir d = get_kex_dir(0);
    kd_kex_msg m = kex_message(1, 255, PAY_RANDOM);
    int done = tb_otne.u_ch_ab.flips_done;
    int mfas;
    m.may_lose = 1;
    kex_wait_tx_idle(1);
    kex_baseline(0);
    take_baselines();
    kex_send_ok(1, m);
    kex_wait_in_frame(1, 40);
    mfas = mfas_ahead_a(tb_otne.u_mon_a.prev_mfas + 3);
    d.far_gap_mfas = mfas;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_ch_ab.plan_uncorrectable(3, 0);
    tb_otne.u_ch_ab.arm_flips(mfas, 1);
    wait_flips(done);
    $display("GCC byte 0 in an uncorrectable codeword at cycle %0d (MFAS %02x)", tb_otne.cycle,
             mfas);
    kex_wait_on_line(1, 200);
    kex_send_ok(1, kex_message(1, 30, PAY_RANDOM));
    kex_wait_delivered(1, 60);
    if (m.delivered) fail("the message hit by the uncorrectable codeword was delivered");
    kex_snapshot(0);
    read_moves();
    expect_moved(0, "FEC_UNCORR", 1, 1);
    kex_expect(0, KC_DROP_ABORT, 1, 1, "uncorrectable GCC bytes in mid-message");
    kex_expect(0, KC_RX_ACCEPTED, 1, 1, "the message after it");
    kex_expect_far_model(1, "uncorrectable codeword");
    tb_otne.u_sb_ab.arm_strict();
  endtask

  // the far end reads nothing: four messages wait in its slots, the rest are overruns
  task automatic kex_no_release_case(input bit from_a);
    kd_kex_dir d = get_kex_dir(end_of(from_a));
    int far = end_of(!from_a);
    bit got;
    kex_wait_tx_idle(from_a);
    kex_frames(4);
    kex_auto_read[far] = 0;
    kex_baseline(!from_a);
    kd_m_kex_rx_set_slots(d.far_rx, 4);
    for (int i = 0; i < 6; i++) begin
      kd_kex_msg m = kex_message(from_a, 8 + i, PAY_RANDOM);
      m.may_lose = i >= 4;
      kex_wait_fill(from_a);
      kex_send_ok(from_a, m);
    end
    kex_wait_on_line(from_a, 200);
    kex_frames(6);
    kex_snapshot(!from_a);
    kex_expect(!from_a, KC_DROP_OVERRUN, 2, 2, "messages with every slot waiting");
    kex_expect(!from_a, KC_RX_ACCEPTED, 4, 4, "messages before the slots ran out");
    for (int i = 0; i < 4; i++) begin
      kex_take(!from_a, got);
      if (!got) fail($sformatf("%s: waiting message %0d not ready", from_a ? "B" : "A", i));
      kd_m_kex_rx_release(d.far_rx);
    end
    kex_take(!from_a, got);
    if (got) fail($sformatf("%s: a fifth message was waiting", from_a ? "B" : "A"));
    kex_auto_read[far] = 1;
    kex_send_ok(from_a, kex_message(from_a, 9, PAY_RANDOM));
    kex_wait_delivered(from_a, 60);
    kex_snapshot(!from_a);
    kex_expect_far_model(from_a, "overruns");
    kd_m_kex_rx_set_slots(d.far_rx, 1000000);
  endtask

  // slot RAM errors of one direction: transmit single and double on the fill, a double after
  // the transmit job, receive single and double on the deframer's store, and a double after the
  // receive job that the reader finds
  task automatic kex_ecc_case(input bit from_a);
    kd_kex_dir d = get_kex_dir(end_of(from_a));
    bit to_a = !from_a;
    kd_kex_msg m;
    longint deadline;

    kex_wait_tx_idle(from_a);
    kex_baseline(from_a);
    kex_baseline(to_a);

    // transmit single on the first data word: corrected, message delivered
    if (from_a) tb_otne.u_apb_a.inject(INJ_KEX_TX_SINGLE);
    else tb_otne.u_apb_b.inject(INJ_KEX_TX_SINGLE);
    kex_send_ok(from_a, kex_message(from_a, 20, PAY_RANDOM));
    kex_wait_delivered(from_a, 60);

    // transmit double on the first data word: the job drops the message
    if (from_a) tb_otne.u_apb_a.inject(INJ_KEX_TX_DOUBLE);
    else tb_otne.u_apb_b.inject(INJ_KEX_TX_DOUBLE);
    m = kex_message(from_a, 20, PAY_RANDOM);
    m.may_lose = 1;
    kex_send_ok(from_a, m);
    kex_frames(12);

    // a double error armed after the fill lands on the job's write-back, so the framer meets it
    // and sends an abort
    kex_wait_tx_idle(from_a);
    m = kex_message(from_a, 40, PAY_RANDOM);
    m.may_lose = 1;
    for (int w = 0; w < 10; w++)
    kex_write(from_a, KEX_TX_DATA, {m.data[4*w], m.data[4*w+1], m.data[4*w+2], m.data[4*w+3]});
    if (from_a) tb_otne.u_apb_a.inject(INJ_KEX_TX_DOUBLE);
    else tb_otne.u_apb_b.inject(INJ_KEX_TX_DOUBLE);
    d.drops_allowed++;
    begin
      logic [31:0] unused;
      bit err;
      m.seq = kex_next_seq[end_of(from_a)];
      m.key = kex_tx_key[end_of(from_a)];
      m.id = kex_tx_id[end_of(from_a)];
      kex_transfer(from_a, 1, KEX_SEND, (m.msg_type << KEX_SEND_TYPE) | 40, unused, err);
      if (err) fail("send after the data words refused");
      else begin
        m.sent_cycle = tb_otne.cycle;
        kex_next_seq[end_of(from_a)]++;
        d.add(m);
      end
    end
    kex_frames(20);
    if (d.line_drops[KD_KEX_EV_ABORT] == 0)
      fail($sformatf("%s: no abort on the line after a double error behind the transmit job",
                     d.name));

    // receive single on the stored word: corrected, delivered
    if (to_a) tb_otne.u_apb_a.inject(INJ_KEX_RX_SINGLE);
    else tb_otne.u_apb_b.inject(INJ_KEX_RX_SINGLE);
    kex_send_ok(from_a, kex_message(from_a, 20, PAY_RANDOM));
    kex_wait_delivered(from_a, 60);

    // receive double on the stored word: the receive job drops it
    if (to_a) tb_otne.u_apb_a.inject(INJ_KEX_RX_DOUBLE);
    else tb_otne.u_apb_b.inject(INJ_KEX_RX_DOUBLE);
    m = kex_message(from_a, 20, PAY_RANDOM);
    m.may_lose = 1;
    kex_send_ok(from_a, m);
    kex_wait_on_line(from_a, 60);
    kex_frames(6);

    // receive double after the whole payload was stored, before the job writes the plaintext
    // back: the reader finds the message damaged
    m = kex_message(from_a, 4, PAY_RANDOM);
    m.may_lose = 1;
    kex_send_ok(from_a, m);
    kex_wait_in_frame(from_a, 24);
    if (kd_m_kex_rx_frame_bytes(d.line_rx) < 30) begin
      if (to_a) tb_otne.u_apb_a.inject(INJ_KEX_RX_DOUBLE);
      else tb_otne.u_apb_b.inject(INJ_KEX_RX_DOUBLE);
      $display("%s: receive double error armed at cycle %0d, %0d bytes of the frame on the line",
               d.name, tb_otne.cycle, kd_m_kex_rx_frame_bytes(d.line_rx));
    end else fail("missed the window between the last payload word and the closing flag");
    kex_wait_on_line(from_a, 60);
    kex_frames(8);
    if (m.delivered) fail("a message read with a double error was delivered as good");
    kex_send_ok(from_a, kex_message(from_a, 9, PAY_RANDOM));
    kex_wait_delivered(from_a, 60);

    kex_snapshot(from_a);
    kex_snapshot(to_a);
    $display("KD-KEX %s slot errors, sender counters:%s", d.name, kex_moves_text(from_a));
    $display("KD-KEX %s slot errors, receiver counters:%s", d.name, kex_moves_text(to_a));
    kex_expect(from_a, KC_ECC_CORR, 1, 1, "transmit single error");
    kex_expect(from_a, KC_ECC_UNCORR, 2, 2, "transmit double errors");
    kex_expect(from_a, KC_TX_DROP_ECC, 2, 2, "transmit double errors");
    kex_expect(to_a, KC_ECC_CORR, 2, 2, "receive single error, read by the hash and the decrypt");
    kex_expect(to_a, KC_ECC_UNCORR, 2, 2, "receive double errors");
    kex_expect(to_a, KC_RX_DROP_ECC, 1, 1, "receive double error on the stored word");
    kex_expect(to_a, KC_DROP_ABORT, 1, 1, "abort after the framer's double error");
  endtask

  // a lane cut in mid-message, after which the next message passes
  task automatic kex_cut_case();
    kd_kex_dir d = get_kex_dir(0);
    kd_kex_msg m = kex_message(1, 255, PAY_RANDOM);
    m.may_lose = 1;
    kex_wait_tx_idle(1);
    kex_baseline(0);
    kex_send_ok(1, m);
    kex_wait_in_frame(1, 60);
    d.far_model = 0;
    tb_otne.u_sb_ab.disarm();
    tb_otne.u_mon_b.disarm();
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 1);
    repeat (8000 * 425 / 1000) @(posedge tb_otne.clk);
    for (int p = 0; p < LANES; p++) tb_otne.u_ch_ab.set_cut(p, 0);
    $display("all lanes A to B cut for 8 us in mid-message, back at cycle %0d", tb_otne.cycle);
    wait_link_up(400);
    kex_wait_on_line(1, 200);
    kex_send_ok(1, kex_message(1, 33, PAY_RANDOM));
    kex_wait_delivered(1, 80);
    if (m.delivered) fail("the message cut in its middle was delivered");
    kex_snapshot(0);
    $display("KD-KEX lane cut: B counters:%s", kex_moves_text(0));
    kex_expect(0, KC_DROP_ABORT, 1, 1, "gap in mid-message");
    for (int i = KC_DROP_FCS; i < KC_DROP_ABORT; i++) kex_expect(0, i, 0, 0, "lane cut");
    kex_expect(0, KC_RX_ACCEPTED, 1, 1, "the message after the cut");
  endtask

  task automatic kex_faults_test();
    kex_start();
    kex_auto_read = '{1, 1};
    kex_reader(1);
    kex_reader(0);
    kex_frames(4);
    kex_codeword_case();
    kex_no_release_case(1);
    kex_no_release_case(0);
    kex_ecc_case(1);
    kex_ecc_case(0);
    kex_cut_case();
    kex_frames(8);
    kex_final_checks();
  endtask

  // ------------------------------------------------------------------------------------------
  // resets, zeroize, key loads and enables in mid-message

  // A long message each way, both in their middle on the line
  task automatic kex_both_in_flight(output kd_kex_msg ab, output kd_kex_msg ba);
    kex_wait_tx_idle(1);
    kex_wait_tx_idle(0);
    ab = kex_message(1, 200, PAY_RANDOM);
    ba = kex_message(0, 200, PAY_RANDOM);
    ab.may_lose = 1;
    ba.may_lose = 1;
    fork
      kex_send_ok(1, ab);
      kex_send_ok(0, ba);
    join
    fork
      kex_wait_in_frame(1, 80);
      kex_wait_in_frame(0, 80);
    join
  endtask

  // the first access after a reset, on the first pclk edge after its release: KEX_STATUS
  task automatic kex_first_access(input string what);
    logic [31:0] value;
    bit err;
    tb_otne.u_apb_a.transfer(0, KEX_STATUS, 0, value, err);
    if (err || $isunknown(value))
      fail($sformatf("KEX_STATUS right after %s: %08h, pslverr %0d", what, value, err));
    else if (value[KEX_ST_TX_KEY_VALID] || value[KEX_ST_RX_KEY_VALID] || value[KEX_ST_RX_READY])
      fail($sformatf("KEX_STATUS right after %s: %08h, keys or a message left", what, value));
  endtask

  task automatic kex_restart_a(input string what);
    bit refused;
    kex_write(1, KEX_TX_ID, kex_tx_id[0]);
    kex_write(1, KEX_RX_ID, kex_tx_id[1]);
    kex_new_keys(1, kex_next_seq[0] + 64'h100);
    kex_tx_key[1] = random_key();
    kex_wait_tx_idle(0);
    kex_load_pair(0, kex_next_seq[1] + 64'h100, refused);
    if (refused) fail($sformatf("B: channel transmit key load refused after %s", what));
    kex_enable(1, 1, 1);
    kex_frames(4);
  endtask

  // both ways must carry a message again
  task automatic kex_both_pass(input string what);
    kd_kex_msg ab = kex_message(1, 21, PAY_RANDOM);
    kd_kex_msg ba = kex_message(0, 22, PAY_RANDOM);
    fork
      kex_send_ok(1, ab);
      kex_send_ok(0, ba);
    join
    fork
      kex_wait_delivered(1, 80);
      kex_wait_delivered(0, 80);
    join
    if (!ab.delivered || !ba.delivered) fail($sformatf("no message both ways after %s", what));
    kex_check_seq_floor(1, kex_last_delivered_seq(1), {"after ", what});
    kex_check_seq_floor(0, kex_last_delivered_seq(0), {"after ", what});
  endtask

  task automatic kex_resets_test();
    kd_kex_msg ab;
    kd_kex_msg ba;
    longint unsigned value;
    logic [31:0] word;
    bit refused;
    kd_kex_dir d_ab = get_kex_dir(0);
    kd_kex_dir d_ba = get_kex_dir(1);

    kex_start();
    kex_auto_read = '{1, 1};
    kex_reader(1);
    kex_reader(0);
    kex_frames(4);
    d_ab.far_model = 0;
    d_ba.far_model = 0;

    // management reset of A alone: all of A's channel cleared, keys included
    kex_both_in_flight(ab, ba);
    d_ab.drops_allowed += 1;
    kex_baseline(0);
    @(posedge tb_otne.pclk);
    tb_otne.a_management_reset <= 1;
    repeat (8) @(posedge tb_otne.pclk);
    tb_otne.a_management_reset <= 0;
    kex_first_access("A's management reset");
    $display("A management reset in mid-message released at cycle %0d", tb_otne.cycle);
    kex_read64(1, KEX_TX_SEQ_LO, value);
    if (value != 0) fail($sformatf("KEX_TX_SEQ %0h after A's management reset", value));
    kex_read64(1, KEX_RX_FLOOR_LO, value);
    if (value != 0) fail($sformatf("KEX_RX_FLOOR %0h after A's management reset", value));
    kex_read(1, KEX_CTRL, word);
    if (word != 0) fail($sformatf("KEX_CTRL %08h after A's management reset", word));

    // software writes A's configuration again, the same set the datapath still runs on
    tb_otne.u_apb_a.configure(ctrl_base | (tx_slot_ab << tb_otne.u_apb_a.CTRL_TX_SLOT), 4,
                              aid_ab, aid_ba);
    kex_tx_on[0] = 0;
    kex_rx_on[0] = 0;
    kex_paths(0);
    d_ab.client_bytes = 1;
    kex_frames(6);
    kex_paths(1);
    kex_restart_a("the management reset");
    kex_both_pass("A's management reset");
    kex_snapshot(0);
    $display("KD-KEX after A's management reset, B counters:%s", kex_moves_text(0));
    if (kex_moved(0, KC_DROP_LEN) + kex_moved(0, KC_DROP_FCS) + kex_moved(0, KC_DROP_ABORT) < 1)
      fail("B counted no drop for the message A lost in its management reset");

    // datapath reset of A alone: the channel keeps its keys, the frame each way is lost
    kex_both_in_flight(ab, ba);
    d_ab.drops_allowed += 2;
    kex_baseline(1);
    kex_baseline(0);
    datapath_reset_a();
    kex_first_access_keys("A's datapath reset");
    wait_link_up(400);
    kex_frames(8);
    kex_both_pass("A's datapath reset");
    kex_snapshot(1);
    $display("KD-KEX after A's datapath reset, A counters:%s", kex_moves_text(1));
    kex_expect(1, KC_TX_LOST, 1, 1, "the message on the wire at the datapath reset");

    // channel zeroize at A in mid-message both ways
    kex_both_in_flight(ab, ba);
    d_ab.drops_allowed += 1;
    kex_baseline(1);
    kex_baseline(0);
    kex_write(1, KEX_CMD, KEX_CMD_ZEROIZE);
    kex_wait_status(1, KEX_ST_ZEROIZE_BUSY, 0, 400, "zeroize done");
    kex_read(1, KEX_STATUS, word);
    if (word[KEX_ST_TX_KEY_VALID] || word[KEX_ST_RX_KEY_VALID])
      fail($sformatf("KEX_STATUS %08h after zeroize, keys valid", word));
    kex_read64(1, KEX_TX_SEQ_LO, value);
    if (value != 0) fail($sformatf("KEX_TX_SEQ %0h after zeroize", value));
    kex_read64(1, KEX_RX_FLOOR_LO, value);
    if (value != 0) fail($sformatf("KEX_RX_FLOOR %0h after zeroize", value));
    kex_frames(6);
    kex_restart_a("zeroize");
    kex_both_pass("zeroize");
    kex_snapshot(1);
    kex_snapshot(0);
    kex_expect(1, KC_TX_LOST, 1, 1, "message on the wire at zeroize");
    kex_expect(1, KC_RX_DROP_KEY, 1, 1, "frame in the deframer at zeroize");
    kex_expect(0, KC_DROP_ABORT, 1, 1, "abort after zeroize");

    // key loads in mid-message: the transmit load refused, the receive load drops the frame
    kex_both_in_flight(ab, ba);
    kex_baseline(1);
    kex_baseline(0);
    kex_load_key(1, 0, random_key(), kex_next_seq[0] + 5, refused, 0);
    if (!refused) fail("A: channel transmit key load with a message on the wire was taken");
    kex_load_key(0, 1, kex_tx_key[0], kex_next_seq[0] - 1, refused);
    if (refused) fail("B: channel receive key load refused");
    ab.may_lose = 1;
    kex_wait_on_line(1, 100);
    kex_wait_on_line(0, 100);
    kex_both_pass("the key loads");
    kex_snapshot(0);
    kex_expect(0, KC_RX_DROP_KEY, 1, 1, "frame in the deframer at the receive key load");
    kex_expect(0, KC_RX_ACCEPTED, 1, 1, "the first message under the new receive key");

    // enables off in mid-message: A's transmitter, then B's receiver
    kex_both_in_flight(ab, ba);
    d_ab.drops_allowed += 1;
    kex_baseline(1);
    kex_baseline(0);
    kex_set_tx(1, 0);
    kex_frames(6);
    kex_set_tx(1, 1);
    kex_wait_on_line(0, 100);
    kex_frames(4);
    kex_both_pass("A's transmit enable off");
    kex_snapshot(1);
    kex_snapshot(0);
    kex_expect(1, KC_TX_LOST, 1, 1, "message on the wire with the enable off");
    if (kex_moved(0, KC_DROP_LEN) + kex_moved(0, KC_DROP_FCS) + kex_moved(0, KC_DROP_ABORT) < 1)
      fail("B counted no drop for the message cut by A's enable");

    kex_both_in_flight(ab, ba);
    kex_baseline(0);
    kex_set_rx(0, 0);
    kex_frames(6);
    kex_set_rx(0, 1);
    kex_wait_on_line(1, 100);
    kex_frames(4);
    kex_both_pass("B's receive enable off");
    kex_snapshot(0);
    kex_expect(0, KC_DROP_ABORT, 1, 1, "frame in the deframer with the receive enable off");
    kex_frames(8);
    kex_final_checks();
  endtask

  // after a datapath reset the channel keeps its keys
  task automatic kex_first_access_keys(input string what);
    logic [31:0] value;
    kex_read(1, KEX_STATUS, value);
    if (!value[KEX_ST_TX_KEY_VALID] || !value[KEX_ST_RX_KEY_VALID])
      fail($sformatf("KEX_STATUS %08h after %s, channel keys lost", value, what));
  endtask

  // ------------------------------------------------------------------------------------------
  // traffic keys agreed over the channel, loaded at both ends and switched with no failed SMF

  task automatic kex_rotation_rounds();
    kd_kex_msg share_a;
    kd_kex_msg share_b;
    logic [255:0] agreed;
    logic [255:0] heard_at_a;
    logic [255:0] heard_at_b;
    longint unsigned start;

    for (int round = 0; round < 2; round++) begin
      share_a = kex_message(1, 32, PAY_RANDOM, 8'h10);
      share_b = kex_message(0, 32, PAY_RANDOM, 8'h11);
      fork
        kex_send_ok(1, share_a);
        kex_send_ok(0, share_b);
      join
      fork
        kex_wait_delivered(1, 80);
        kex_wait_delivered(0, 80);
      join

      // each end's software combines its own share with the one it read
      for (int i = 0; i < 32; i++) begin
        heard_at_b[255-8*i-:8] = kex_last_read[0][i] ^ share_b.data[i];
        heard_at_a[255-8*i-:8] = kex_last_read[1][i] ^ share_a.data[i];
      end
      if (heard_at_a != heard_at_b) fail("the two ends agreed on different traffic keys");
      agreed = heard_at_a;
      start = {1'b0, 31'($urandom()), 32'($urandom())} + 1;
      kex_traffic_switch(1, agreed, start);
      kex_traffic_switch(0, ~agreed, start + 7);
      kex_frames(40);
    end
  endtask

  // load the agreed key into the standby slots of one direction and switch to it
  task automatic kex_traffic_switch(input bit from_a, input logic [255:0] key,
                                    input longint unsigned start);
    int next = 1 - (from_a ? tx_slot_ab : tx_slot_ba);
    if (from_a) begin
      tb_otne.u_mon_a.set_key(next, key, start);
      tb_otne.u_mon_a.load_far_key(next, key, start - 1);
      tb_otne.u_apb_b.load_key(1, next, key, start - 1);
      tb_otne.u_apb_a.load_key(0, next, key, start);
      tb_otne.u_apb_a.write(tb_otne.u_apb_a.CTRL, ctrl_base | (next << tb_otne.u_apb_a.CTRL_TX_SLOT));
      tb_otne.u_apb_a.wait_status(1 << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE,
                                  next << tb_otne.u_apb_a.ST_TX_SLOT_ACTIVE, 20000,
                                  "transmit slot switch to the agreed key");
      tb_otne.u_mon_a.expect_slot = next;
      tx_slot_ab = next;
    end else begin
      tb_otne.u_mon_b.set_key(next, key, start);
      tb_otne.u_mon_b.load_far_key(next, key, start - 1);
      tb_otne.u_apb_a.load_key(1, next, key, start - 1);
      tb_otne.u_apb_b.load_key(0, next, key, start);
      tb_otne.u_apb_b.write(tb_otne.u_apb_b.CTRL, ctrl_base | (next << tb_otne.u_apb_b.CTRL_TX_SLOT));
      tb_otne.u_apb_b.wait_status(1 << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE,
                                  next << tb_otne.u_apb_b.ST_TX_SLOT_ACTIVE, 20000,
                                  "transmit slot switch to the agreed key");
      tb_otne.u_mon_b.expect_slot = next;
      tx_slot_ba = next;
    end
    $display("%s to %s now sends under the agreed key in slot %0d, cycle %0d", from_a ? "A" : "B",
             from_a ? "B" : "A", next, tb_otne.cycle);
  endtask

  `include "kd_tb_kex_campaign.svh"

  task automatic run_kex_test();
    case (test)
      "kex-messages": kex_messages_test();
      "kex-replay": kex_replay_test();
      "kex-faults": kex_faults_test();
      "kex-resets": kex_resets_test();
      default: fail($sformatf("no channel test %s", test));
    endcase
  endtask
