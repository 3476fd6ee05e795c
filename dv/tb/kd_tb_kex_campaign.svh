  // Channel traffic through the fault campaign, with every loss cause provoked once each way

  localparam int KEX_CAUSES = 10;
  localparam string KEX_CAUSE_NAME[KEX_CAUSES] = '{
      "FCS", "length", "replay", "tag", "overrun", "abort", "receive ECC", "key change",
      "transmit ECC", "transmit lost"
  };
  localparam int KEX_CAUSE_COUNTER[KEX_CAUSES] = '{
      KC_DROP_FCS, KC_DROP_LEN, KC_DROP_REPLAY, KC_DROP_TAG, KC_DROP_OVERRUN, KC_DROP_ABORT,
      KC_RX_DROP_ECC, KC_RX_DROP_KEY, KC_TX_DROP_ECC, KC_TX_LOST
  };

  bit kex_campaign_on = 0;
  bit kex_traffic_paused[2] = '{0, 0};
  int kex_causes_done = 0;
  int kex_cause_hits[KEX_CAUSES][2];
  int cov_kex_cause;
  int cov_kex_direction;

  covergroup campaign_kex_cg;
    cause: coverpoint cov_kex_cause {bins cause[] = {[0 : KEX_CAUSES - 1]};}
    direction: coverpoint cov_kex_direction {bins a_to_b = {0}; bins b_to_a = {1};}
    cause_x_direction: cross cause, direction;
  endgroup

  campaign_kex_cg kex_cg = new();

  // messages of 1 to 64 bytes one way while the campaign runs, every one allowed to be lost
  task automatic kex_campaign_traffic(input bit from_a);
    int e = end_of(from_a);
    logic [31:0] status;
    while (kex_campaign_on) begin
      kd_kex_msg m;
      repeat ($urandom_range(2, 6) * CYCLES_PER_FRAME) @(posedge tb_otne.clk);
      if (kex_traffic_paused[e]) continue;
      kex_status(from_a, status);
      if (!status[KEX_ST_FILL] || !status[KEX_ST_TX_KEY_VALID]) continue;
      m = kex_message(from_a, $urandom_range(1, 64), $urandom_range(1) ? PAY_DENSE : PAY_RANDOM);
      m.may_lose = 1;
      kex_send_ok(from_a, m);
    end
  endtask

  // a recorded frame of this direction, stuffed, without its closing flag
  function automatic void kex_recorded(input bit from_a, output byte unsigned bytes[$]);
    kd_kex_dir d = get_kex_dir(end_of(from_a));
    bytes.delete();
    for (int i = d.sent.size() - 1; i >= 0; i--)
    if (d.sent[i].delivered && d.sent[i].raw.size() > 1) begin
      bytes = d.sent[i].raw;
      void'(bytes.pop_back());
      return;
    end
  endfunction

  task automatic kex_count_now(input bit is_a, input int index, output int unsigned value);
    kex_snapshot(is_a);
    value = kex_counts[end_of(is_a)][index];
  endtask

  // One try at a loss cause, from sender from_a to its far end. The faults of the campaign can
  // swallow a try (a cut over the frame, say), so each cause is tried until its counter moves.
  task automatic kex_cause_try(input bit from_a, input int cause);
    int e = end_of(from_a);
    int far = end_of(!from_a);
    kd_kex_msg m;
    byte unsigned recorded[$];
    byte unsigned stream[$];
    longint unsigned floor;
    logic [31:0] high;
    bit refused;

    case (cause)
      3: begin
        if (from_a) tb_otne.u_apb_a.inject(INJ_KEX_TAG);
        else tb_otne.u_apb_b.inject(INJ_KEX_TAG);
        begin
          kd_kex_dir d = get_kex_dir(e);
          d.tag_inject_pending++;
        end
        m = kex_message(from_a, 4, PAY_RANDOM);
        m.may_lose = 1;
        kex_send_ok(from_a, m);
        kex_wait_on_line(from_a, 100);
      end
      4: begin
        kex_auto_read[far] = 0;
        kex_wait_on_line(from_a, 300);
        for (int i = 0; i < 5; i++) begin
          m = kex_message(from_a, 1, PAY_RANDOM);
          m.may_lose = 1;
          kex_wait_fill(from_a);
          kex_send_ok(from_a, m);
        end
        kex_wait_on_line(from_a, 300);
        kex_auto_read[far] = 1;
      end
      6: begin
        if (from_a) tb_otne.u_apb_b.inject(INJ_KEX_RX_DOUBLE);
        else tb_otne.u_apb_a.inject(INJ_KEX_RX_DOUBLE);
        m = kex_message(from_a, 8, PAY_RANDOM);
        m.may_lose = 1;
        kex_send_ok(from_a, m);
        kex_wait_on_line(from_a, 100);
      end
      7: begin
        m = kex_message(from_a, 60, PAY_RANDOM);
        m.may_lose = 1;
        kex_send_ok(from_a, m);
        kex_wait_in_frame(from_a, 30);
        kex_read(!from_a, KEX_RX_FLOOR_LO + 4, high);
        kex_read64(!from_a, KEX_RX_FLOOR_LO, floor);
        if (floor[63:32] != high) kex_read64(!from_a, KEX_RX_FLOOR_LO, floor);
        kex_load_key(!from_a, 1, kex_tx_key[e], floor, refused);
        kex_wait_on_line(from_a, 100);
      end
      8: begin
        if (from_a) tb_otne.u_apb_a.inject(INJ_KEX_TX_DOUBLE);
        else tb_otne.u_apb_b.inject(INJ_KEX_TX_DOUBLE);
        m = kex_message(from_a, 8, PAY_RANDOM);
        m.may_lose = 1;
        kex_send_ok(from_a, m);
        kex_wait_on_line(from_a, 100);
      end
      9: begin
        // the transmit enable cleared in mid-message, then the client's bytes: a recorded frame
        // again, the same spoilt, and a run longer than its header's length allows
        m = kex_message(from_a, 60, PAY_RANDOM);
        m.may_lose = 1;
        kex_send_ok(from_a, m);
        kex_wait_in_frame(from_a, 30);
        kex_set_tx(from_a, 0);
        kex_recorded(from_a, recorded);
        if (recorded.size() > 0) begin
          stream = recorded;
          stream.push_back(8'h7E);
          for (int i = recorded.size() - 1; i > 0; i--)
          if (!(recorded[i] inside {8'h7C, 8'h7D, 8'h7E, 8'h7F}) && recorded[i-1] != 8'h7D) begin
            recorded[i] ^= 8'h01;
            break;
          end
          stream = {stream, recorded};
          stream.push_back(8'h7E);
        end
        for (int i = 0; i < 40; i++) stream.push_back(i < 4 ? (i == 3 ? 8'h01 : 8'h00) : 8'h31 + i % 9);
        kex_client_bytes(from_a, stream);
        kex_client_drain(from_a);
        kex_set_tx(from_a, 1);
        kex_frames(4);
      end
      default: begin
        m = kex_message(from_a, 60, PAY_RANDOM);
        m.may_lose = 1;
        kex_send_ok(from_a, m);
        kex_wait_in_frame(from_a, 30);
        kex_set_rx(!from_a, 0);
        kex_frames(2);
        kex_set_rx(!from_a, 1);
        kex_wait_on_line(from_a, 100);
      end
    endcase
  endtask

  // every loss cause of one direction, each tried until it counts
  task automatic kex_campaign_causes(input bit from_a);
    int e = end_of(from_a);
    int order[7] = '{3, 4, 6, 7, 8, 9, 5};
    kex_traffic_paused[e] = 1;
    foreach (order[k]) begin
      int cause = order[k];
      int counters[$];
      int unsigned previous[$];
      if (cause == 9) counters = '{KC_TX_LOST, KC_DROP_FCS, KC_DROP_LEN, KC_DROP_REPLAY};
      else counters = '{KEX_CAUSE_COUNTER[cause]};
      for (int attempt = 0; attempt < 6; attempt++) begin
        bit all_moved = 1;
        previous.delete();
        foreach (counters[i]) begin
          int unsigned value;
          kex_count_now((counters[i] == KC_TX_DROP_ECC || counters[i] == KC_TX_LOST) ? from_a : !from_a,
                        counters[i], value);
          previous.push_back(value);
        end
        kex_cause_try(from_a, cause);
        kex_frames(3);
        foreach (counters[i]) begin
          int unsigned value;
          kex_count_now((counters[i] == KC_TX_DROP_ECC || counters[i] == KC_TX_LOST) ? from_a : !from_a,
                        counters[i], value);
          if (value == previous[i]) all_moved = 0;
        end
        if (all_moved) break;
        $display("channel %s: %s try %0d swallowed by a fault, again", get_kex_dir(e).name,
                 KEX_CAUSE_NAME[cause], attempt + 1);
      end
    end
    kex_traffic_paused[e] = 0;
    kex_causes_done++;
    $display("channel %s: every loss cause counted by cycle %0d", get_kex_dir(e).name,
             tb_otne.cycle);
  endtask

  task automatic kex_campaign_start();
    kd_kex_dir ab = get_kex_dir(0);
    kd_kex_dir ba = get_kex_dir(1);
    kex_start();
    ab.far_model = 0;
    ba.far_model = 0;
    kex_auto_read = '{1, 1};
    kex_reader(1);
    kex_reader(0);
    kex_baseline(1);
    kex_baseline(0);
    kex_campaign_on = 1;
    fork
      kex_campaign_traffic(1);
      kex_campaign_traffic(0);
      kex_campaign_causes(1);
      kex_campaign_causes(0);
    join_none
  endtask

  // after the faults: one more message each way must arrive, and every cause must have counted
  task automatic kex_campaign_end();
    int empty = 0;
    kd_kex_msg ab;
    kd_kex_msg ba;
    wait (kex_causes_done == 2);
    kex_campaign_on = 0;
    kex_wait_on_line(1, 300);
    kex_wait_on_line(0, 300);
    ab = kex_message(1, 33, PAY_RANDOM);
    ba = kex_message(0, 33, PAY_RANDOM);
    fork
      kex_send_ok(1, ab);
      kex_send_ok(0, ba);
    join
    fork
      kex_wait_delivered(1, 80);
      kex_wait_delivered(0, 80);
    join
    kex_snapshot(1);
    kex_snapshot(0);
    $display("KD-KEX campaign, A counters:%s", kex_moves_text(1));
    $display("KD-KEX campaign, B counters:%s", kex_moves_text(0));
    $display("KD-CAMPAIGN-COVER channel loss causes (A to B, B to A):");
    for (int c = 0; c < KEX_CAUSES; c++) begin
      for (int dir = 0; dir < 2; dir++) begin
        bit receiver_is_a = dir == 1;
        bit counts_at_sender = c >= 8;
        bit at_a = counts_at_sender ? !receiver_is_a : receiver_is_a;
        kex_cause_hits[c][dir] = kex_moved(at_a, KEX_CAUSE_COUNTER[c]);
        cov_kex_cause = c;
        cov_kex_direction = dir;
        repeat (kex_cause_hits[c][dir]) kex_cg.sample();
        if (kex_cause_hits[c][dir] == 0) empty++;
      end
      $display("  %s %3d %3d", padded(KEX_CAUSE_NAME[c]), kex_cause_hits[c][0],
               kex_cause_hits[c][1]);
    end
    if (empty > 0) fail($sformatf("%0d channel loss cause bins of the campaign are empty", empty));
    kex_final_checks();
  endtask
