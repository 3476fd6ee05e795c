  // Test sequences of tb_kex, included into the module

  localparam longint unsigned ALL_ONES = 64'hFFFF_FFFF_FFFF_FFFF;

  class kex_tests;

    // -------------------------------------------------------------------------------------------
    // Common steps

    task reset_end(input int e, input int low_cycles);
      @(posedge pclk);
      #1;
      presetn[e] = 1'b0;
      line_ready[e] = 1'b0;
      repeat (low_cycles) @(posedge pclk);
      model_reset(e);
      wire_reset(e);
      rx_reset(e);
      #1;
      presetn[e] = 1'b1;
    endtask

    function void wire_reset(input int e);
      in_frame[e] = 0;
      esc_seen[e] = 0;
      flags_run[e] = 0;
      last_close[e] = 0;
    endfunction

    function void rx_reset(input int e);
      rx_open[e] = 0;
      rx_key_drop_frame[e] = 0;
      rx_unreleased[e] = 0;
      exp_read[e].delete();
      model_rx_restart(1 - e);
    endfunction

    task line_up(input int e);
      repeat (8) @(posedge pclk);
      #1;
      line_ready[e] = 1'b1;
    endtask

    task start(input int period);
      period_x10 = period;
      for (int e = 0; e < ENDS; e++) begin
        tick_acc[e] = cycle * 10 + 37 * e;
        schedule_tick(e);
      end
      for (int e = 0; e < ENDS; e++) reset_end(e, 4);
      for (int e = 0; e < ENDS; e++) line_up(e);
      repeat (4) @(posedge pclk);
      sw.bring_up();
    endtask

    // every message accepted for sending is on the wire, and every message the model accepted
    // has been read
    task drain(input string what, input int limit = 400000);
      longint unsigned start_cycle = cycle;
      logic [31:0] s;
      bit busy;
      do begin
        sw.idle(200);
        busy = 0;
        for (int e = 0; e < ENDS; e++) begin
          if (exp_wire[e].size() > 0 || rx_open[e]) busy = 1;
          // a message that may have been dropped is waited for only as long as its jobs can take
          for (int k = 0; k < exp_read[e].size(); k++) begin
            if (!exp_read[e][k].optional || cycle < exp_read[e][k].closed_at + 6 * JOB_BUDGET) busy = 1;
          end
        end
      end while (busy && cycle - start_cycle < limit);
      for (int e = 0; e < ENDS; e++) begin
        check(exp_wire[e].size() == 0, $sformatf(
              "%s: %s: %0d messages never left the wire check (first seq %0d)", what, end_name(e),
              exp_wire[e].size(), (exp_wire[e].size() > 0) ? exp_wire[e][0].seq : 0));
        while (exp_read[e].size() > 0 && exp_read[e][0].optional) resolve_dropped(e);
        check(exp_read[e].size() == 0, $sformatf(
              "%s: %s: %0d messages the model accepted were never delivered (first seq %0d)", what,
              end_name(e), exp_read[e].size(), (exp_read[e].size() > 0) ? exp_read[e][0].seq : 0));
        exp_read[e].delete();
      end
      // the closing flags of the last messages are still in the crossing
      sw.idle(4 * period_x10 / 10);
    endtask

    // counters through a snapshot, then the alarms, which are cleared afterwards
    task check_counters(input int e, input string what);
      logic [31:0] value, alarm;
      bit err;
      sw.pulse(e, "snap");
      for (int k = 0; k < CNTS; k++) begin
        sw.rd(e, KD_KEX_CNT_BASE + 8'(4 * k), value, err);
        check(!err && value >= exp_cnt[e][k] && value <= exp_cnt[e][k] + cnt_slack[e][k], $sformatf(
              "%s: %s counter %s = %0d, expected %0d%s", what, end_name(e), cnt_name[k], value,
              exp_cnt[e][k], (cnt_slack[e][k] > 0) ? $sformatf(" to %0d", exp_cnt[e][k] +
              cnt_slack[e][k]) : ""));
        // what a slack turned out to be is taken as counted, and a mismatch is reported once
        if (!err) exp_cnt[e][k] = value;
        cnt_slack[e][k] = 0;
      end
      sw.rd(e, KD_KEX_ALARM, alarm, err);
      check(!err && (alarm & alarm_must[e]) == alarm_must[e], $sformatf(
            "%s: %s KEX_ALARM %04x lacks %04x", what, end_name(e), alarm, alarm_must[e] & ~alarm));
      check((alarm & ~(alarm_must[e] | alarm_may[e] | 15'h0003)) == 0, $sformatf(
            "%s: %s KEX_ALARM %04x has unexpected bits %04x", what, end_name(e), alarm,
            alarm & ~(alarm_must[e] | alarm_may[e] | 15'h0003)));
      sw.wr(e, KD_KEX_ALARM, 32'h7FFF);
      sw.rd_check(e, KD_KEX_ALARM, 32'h0, "after clearing every bit");
      alarm_must[e] = 0;
      alarm_may[e] = 0;
    endtask

    task check_both(input string what);
      for (int e = 0; e < ENDS; e++) check_counters(e, what);
    endtask

    task check_seq(input int e, input string what);
      longint unsigned floor = model_floor(1 - e);
      sw.rd_check(e, KD_KEX_TX_SEQ_LO, m_tx_seq[e][31:0], {what, ", TX_SEQ_LO"});
      sw.rd_check(e, KD_KEX_TX_SEQ_HI, m_tx_seq[e][63:32], {what, ", TX_SEQ_HI"});
      sw.rd_check(e, KD_KEX_RX_FLOOR_HI, floor[63:32], {what, ", RX_FLOOR_HI"});
      sw.rd_check(e, KD_KEX_RX_FLOOR_LO, floor[31:0], {what, ", RX_FLOOR_LO"});
    endtask

    task check_no_underrun(input string what);
      for (int e = 0; e < ENDS; e++) begin
        check(underruns[e] == 0, $sformatf("%s: %0d underruns at %s's buffer", what,
                                           underruns[e], end_name(e)));
      end
    endtask

    function int pick_len(input int index);
      int fixed[7] = '{1, 15, 16, 17, 255, 256, 0};
      if (index < 6) return fixed[index];
      return 1 + $urandom % 256;
    endfunction

    // -------------------------------------------------------------------------------------------
    // Messages both ways, every length class, worst stuffing, a full queue

    task test_lengths();
      start(1168);
      fork
        for (int k = 0; k < 12; k++) sw.send_when_free(0, pick_len(k % 7), k % 3);
        for (int k = 0; k < 12; k++) sw.send_when_free(1, pick_len((k + 3) % 7), (k + 1) % 3);
      join
      drain("lengths");
      check_no_underrun("lengths");
      check(flag_checks > 0, "lengths: the queue was never full at a closing flag");
      check_both("lengths");
      for (int e = 0; e < ENDS; e++) check_seq(e, "after traffic");
    endtask

    // -------------------------------------------------------------------------------------------
    // Full queues both ways at the lowest pclk, data ports at the full APB rate

    task test_stream();
      start(292);
      fork
        for (int k = 0; k < 16; k++) sw.send_when_free(0, (k % 4 == 0) ? 256 : 1 + $urandom % 256, k % 3);
        for (int k = 0; k < 16; k++) sw.send_when_free(1, (k % 4 == 1) ? 256 : 1 + $urandom % 256, (k + 1) % 3);
      join
      drain("stream");
      check_no_underrun("stream");
      check(flag_checks > 0, "stream: the queue was never full at a closing flag");
      check_both("stream");
    endtask

    // -------------------------------------------------------------------------------------------
    // Job budgets at 100 MHz with the port otherwise idle

    task test_budget();
      logic [31:0] s;
      kex_msg m;
      longint unsigned sent, done, closed;
      bit accepted;
      start(1168);
      reader_on[0] = 0;
      reader_on[1] = 0;
      for (int pass = 0; pass < 3; pass++) begin
        int len = (pass == 2) ? 1 : 256;
        m = new;
        m.len = len;
        m.mtype = 8'h5A;
        fill_payload(m.plain, len, pass);
        sw.send(0, m, accepted);
        sent = cycle - 1;
        // the job is queued from the cycle after the send, and the status has no lag
        sw.status(0, s);
        check(s[KD_KEX_ST_ENGINE_BUSY] && s[6:4] == 1, $sformatf(
              "budget: STATUS %08x %0d cycles after an accepted send, ENGINE_BUSY and TX_QUEUED 1 expected",
              s, cycle - sent));
        while (!s[KD_KEX_ST_ENGINE_BUSY] && cycle - sent < 100) sw.status(0, s);
        do sw.status(0, s); while (s[KD_KEX_ST_ENGINE_BUSY] && cycle - sent < 5000);
        done = cycle;
        $display("budget: %0d-byte transmit job, send to ENGINE_BUSY clear in %0d cycles", len,
                 done - sent);
        check(done - sent <= JOB_BUDGET + 4, $sformatf(
              "budget: %0d-byte transmit job took %0d cycles", len, done - sent));

        // an idle framer starts the message in the first or second word it builds, which the
        // crossing takes within three frames
        while (taken_bytes[0] == 0 && cycle - done < 10 * 117) @(posedge pclk);
        $display("budget: first byte of the message taken %0d cycles after the job", cycle - done);
        check(cycle - done <= 3 * 117 + 10, $sformatf(
              "budget: the first byte of a ready message was taken %0d cycles after its job, beyond three frames",
              cycle - done));

        // the receive side: closing flag to RX_READY, within 10 frames at 100 MHz
        closed = rx_close_cycle[1];
        while (rx_close_cycle[1] == closed) @(posedge pclk);
        closed = rx_close_cycle[1];
        do sw.status(1, s); while (!s[KD_KEX_ST_RX_READY] && cycle - closed < 20000);
        $display("budget: %0d-byte message ready %0d cycles after its closing flag", len,
                 cycle - closed);
        check(cycle - closed <= 10 * 117, $sformatf(
              "budget: %0d-byte message ready %0d cycles after its closing flag, beyond 10 frames",
              len, cycle - closed));
        reader_on[1] = 1;
        drain("budget");
        reader_on[1] = 0;
      end
      reader_on[0] = 1;
      reader_on[1] = 1;
      check_both("budget");
    endtask

    // -------------------------------------------------------------------------------------------
    // Recorded frames sent again, before and after a later message and while its job is
    // still queued, and whole frames reordered

    task wait_wire_frames(input int d, input int n);
      longint unsigned start_cycle = cycle;
      while (recorded[d].size() < n && cycle - start_cycle < 100000) @(posedge pclk);
      check(recorded[d].size() >= n, "replay: a frame never left the transmitter");
    endtask

    task corrupt_frame(input int d, input int pos, input byte unsigned mask);
      corrupt_pos[d] = pos;
      corrupt_mask[d] = mask;
    endtask

    task send_typed(input int e, input int len, input byte unsigned mtype);
      kex_msg m = new;
      bit accepted;
      m.len = len;
      m.mtype = mtype;
      fill_payload(m.plain, len, 0);
      sw.send(e, m, accepted);
    endtask

    task inject_frame(input int d, ref byte unsigned frame[$], input int gap_word = -1);
      byte unsigned bytes[$];
      bytes.push_back(KD_KEX_FLAG);
      foreach (frame[k]) bytes.push_back(frame[k]);
      bytes.push_back(KD_KEX_FLAG);
      while (bytes.size() % 4 != 0) bytes.push_back(KD_KEX_FLAG);
      for (int k = 0; k < bytes.size(); k += 4) begin
        inject_words[d].push_back({bytes[k], bytes[k+1], bytes[k+2], bytes[k+3]});
        inject_gaps[d].push_back(k / 4 == gap_word);
      end
    endtask

    task wait_sent(input int e);
      longint unsigned start_cycle = cycle;
      while (exp_wire[e].size() > 0 && cycle - start_cycle < 200000) @(posedge pclk);
      check(exp_wire[e].size() == 0, $sformatf("%s: messages not sent after 200000 cycles", end_name(e)));
    endtask

    task wait_line_quiet(input int d);
      while (inject_words[d].size() > 0 || rx_due[d].size() > 0) @(posedge pclk);
      sw.idle(8 * period_x10 / 10);
    endtask

    task test_replay();
      kex_msg m;
      int first;
      byte unsigned m1[$], m7[$], m8[$], m10[$], m11[$];
      start(292);

      // M1 passes, then its copy is dropped, and a later message passes
      first = recorded[0].size();
      sw.send_new(0, 20, 0, m);
      wait_wire_frames(0, first + 1);
      m1 = recorded[0][first];
      drain("replay M1");
      inject_frame(0, m1);
      wait_line_quiet(0);
      sw.send_new(0, 40, 1, m);
      drain("replay after M1");

      // M7 lost to its FCS, its copy right after M8's closing flag while M8's job is queued
      first = recorded[0].size();
      corrupt_frame(0, 1, 8'h01);
      send_typed(0, 1, 8'h07);
      wait_wire_frames(0, first + 1);
      m7 = recorded[0][first];
      drain("replay M7");
      sw.send_new(0, 256, 0, m);
      wait_wire_frames(0, first + 2);
      inject_frame(0, m7);
      m8 = recorded[0][first+1];
      begin
        logic [31:0] slots;
        bit err;
        int replays = rx_events[1][kd_model_pkg::KD_KEX_EV_REPLAY];
        bit queued = 0;
        while (rx_events[1][kd_model_pkg::KD_KEX_EV_REPLAY] == replays) @(posedge pclk);
        sw.rd(1, KD_KEX_SLOTS, slots, err);
        for (int k = 0; k < 4; k++) if (slots[16+4*k+:3] == KD_KEX_RX_QUEUED) queued = 1;
        check(queued, $sformatf(
              "replay: M8's job had finished when M7's copy closed (SLOTS %08x), the case was not reached",
              slots));
      end
      wait_line_quiet(0);
      drain("replay M8 and M7");

      // M8 again after a later message
      sw.send_new(0, 3, 2, m);
      drain("replay M9");
      inject_frame(0, m8);
      inject_frame(0, m1);
      wait_line_quiet(0);

      // M10 and M11 held back, then sent in the other order, then each again
      mute[0] = 1;
      first = recorded[0].size();
      sw.send_new(0, 30, 0, m);
      sw.send_new(0, 31, 1, m);
      wait_wire_frames(0, first + 2);
      m10 = recorded[0][first];
      m11 = recorded[0][first+1];
      drain("replay M10 M11 muted");
      mute[0] = 0;
      inject_frame(0, m11);
      inject_frame(0, m10);
      inject_frame(0, m11);
      wait_line_quiet(0);
      sw.send_new(0, 17, 0, m);
      drain("replay after reorder");
      check(exp_cnt[1][KD_KEX_CNT_DROP_REPLAY] >= 6, $sformatf(
            "replay: the model counts %0d replays, the test meant 6",
            exp_cnt[1][KD_KEX_CNT_DROP_REPLAY]));
      check_both("replay");
      check_seq(1, "after replays");
    endtask

    // -------------------------------------------------------------------------------------------
    // No fill slot while every slot is committed or on the wire

    task test_nofill();
      logic [31:0] s, slots;
      bit err;
      kex_msg m;
      start(1168);
      sw.status(0, s);
      check(s[KD_KEX_ST_FILL] && s[2:1] == 0, $sformatf("nofill: STATUS %08x, fill slot 0 expected", s));
      for (int k = 0; k < 4; k++) begin
        sw.send_new(0, 256, k % 3, m);
        sw.status(0, s);
        check(s[KD_KEX_ST_FILL] == (k < 3) && (k == 3 || s[2:1] == 2'(k + 1)), $sformatf(
              "nofill: STATUS %08x after send %0d", s, k));
      end
      sw.rd(0, KD_KEX_SLOTS, slots, err);
      for (int k = 0; k < 4; k++) begin
        check(slots[4*k+:3] inside {KD_KEX_TX_QUEUED, KD_KEX_TX_READY, KD_KEX_TX_WIRE}, $sformatf(
              "nofill: SLOTS %08x, transmit slot %0d in state %0d with four messages queued", slots,
              k, slots[4*k+:3]));
      end
      sw.status(0, s);
      check(s[6:4] == 4, $sformatf("nofill: TX_QUEUED %0d, expected 4", s[6:4]));
      for (int k = 0; k < 3; k++) begin
        sw.refused_write(0, KD_KEX_TX_DATA, 32'h7E7E_7D7D ^ k, 4'hF, 1, "data port write with no fill slot");
        sw.refused_write(0, KD_KEX_SEND, 32'h0001_0004, 4'hF, 1, "send with no fill slot");
      end
      check_seq(0, "after refused sends");
      drain("nofill", 800000);
      sw.status(0, s);
      check(s[KD_KEX_ST_FILL] && s[6:4] == 0, $sformatf("nofill: STATUS %08x after the queue drained", s));
      sw.send_new(0, 16, 0, m);
      drain("nofill after");
      check_both("nofill");
    endtask

    // -------------------------------------------------------------------------------------------
    // Reads at the full APB rate while the deframer and the receive jobs take
    // the same port

    task test_prefetch();
      start(292);
      for (int k = 0; k < 24; k++) sw.send_when_free(1, 256 - k % 3, k % 3);
      drain("prefetch");
      check_no_underrun("prefetch");
      check_both("prefetch");
    endtask

    // -------------------------------------------------------------------------------------------
    // Both ways at the bound on full queues, with random corruption, gaps and replays on the line

    int faults[3];

    task line_faults(input int d, input int frames);
      for (int k = 0; k < frames; k++) begin
        sw.idle(period_x10 / 10);
        case ($urandom % 150)
          0: begin
            corrupt_frame(d, $urandom % 40, 8'(1 << ($urandom % 8)));
            faults[0]++;
          end
          1: begin
            gap_next[d] = 1;
            faults[1]++;
          end
          2: if (recorded[d].size() > 0 && inject_words[d].size() == 0) begin
            byte unsigned frame[$];
            frame = recorded[d][$urandom % recorded[d].size()];
            inject_frame(d, frame);
            faults[2]++;
          end
          default: ;
        endcase
      end
    endtask

    task test_chaos();
      start(292);
      fork
        for (int k = 0; k < 24; k++) sw.send_when_free(0, 1 + $urandom % 256, k % 3);
        for (int k = 0; k < 24; k++) sw.send_when_free(1, 1 + $urandom % 256, (k + 1) % 3);
        line_faults(0, 1400);
        line_faults(1, 1400);
      join
      drain("chaos");
      $display("chaos: %0d corruptions, %0d gaps, %0d replays; delivered %0d and %0d", faults[0],
               faults[1], faults[2], delivered[0], delivered[1]);
      check_both("chaos");
    endtask

    // -------------------------------------------------------------------------------------------
    // A send in the cycles around the take of the closing flag of the slot on the wire

    task test_fillmeet();
      kex_msg m0, m;
      logic [31:0] s;
      bit accepted;
      int outcome[2];
      start(292);
      reader_on[0] = 1;
      for (int delay = 0; delay < 70; delay++) begin
        longint unsigned start_cycle;
        sw.send_new(0, 24, 0, m0);
        sw.send_new(0, 3, 0, m);
        sw.send_new(0, 5, 0, m);
        wait_on_wire(0);
        m = new;
        m.len = 8;
        m.mtype = 8'h5C;
        fill_payload(m.plain, 8, 2);
        start_cycle = cycle;
        while (taken_bytes[0] < m0.coded.size() - 8 && cycle - start_cycle < 5000) @(posedge pclk);
        sw.idle(delay);
        sw.send(0, m, accepted);
        sw.status(0, s);
        // slot 0 is the only slot that can be free, and only once its closing flag was taken
        check(!s[KD_KEX_ST_FILL] || s[2:1] == 0, $sformatf(
              "fillmeet, delay %0d: STATUS %08x, a fill slot other than slot 0", delay, s));
        outcome[s[KD_KEX_ST_FILL]]++;
        drain($sformatf("fillmeet, delay %0d", delay));
        sw.status(0, s);
        check(s[KD_KEX_ST_FILL] && s[2:1] == 0 && s[6:4] == 0, $sformatf(
              "fillmeet, delay %0d: STATUS %08x after the queue drained", delay, s));
      end
      $display("fillmeet: fill slot free at once after %0d sends, later after %0d", outcome[1], outcome[0]);
      check_both("fillmeet");
    endtask

    // -------------------------------------------------------------------------------------------
    // Receive key loads during a decrypt, a tag compare, with jobs queued and in mid-frame

    task rekey(input int offset, input int len, input string what);
      byte unsigned key_a[32], key_b[32];
      kex_msg m;
      bit refused;
      int waited;
      longint unsigned closed, base;
      for (int k = 0; k < 32; k++) key_a[k] = 8'($urandom);
      base = 1 + $urandom % 4;
      closed = rx_close_cycle[1];
      sw.send_new(0, len, 0, m);
      if (offset < 0) begin
        // mid-frame: half of the frame's words have reached B
        longint unsigned words0 = rx_words[1];
        int half = (m.coded.size() / 4) / 2 + 1;
        while (exp_wire[0].size() > 0 && rx_words[1] < words0 + half + 4) @(posedge pclk);
        check(rx_open[1] == 1, {what, ": the frame had not started at B"});
        sw.key_load(1, 1, key_a, base - 1, refused);
      end else begin
        while (rx_close_cycle[1] == closed) @(posedge pclk);
        closed = rx_close_cycle[1];
        while (cycle < closed + offset) @(posedge pclk);
        sw.key_load(1, 1, key_a, base - 1, refused);
        // a job that has started finishes under the old key, and one starts within 20 cycles
        if (offset >= 20 && exp_read[1].size() > 0) exp_read[1][exp_read[1].size()-1].optional = 0;
      end
      sw.wait_status_clear(1, 32'h1 << KD_KEX_ST_RX_KEY_BUSY, 6 * JOB_BUDGET, "RX_KEY_BUSY", waited);
      wait_sent(0);
      wait_line_quiet(0);
      drain({what, " old key"});
      for (int k = 0; k < 32; k++) key_b[k] = key_a[k];
      sw.key_load(0, 0, key_b, base, refused);
      check(!refused, {what, ": transmit load refused with the queue empty"});
      sw.wait_status_clear(0, 32'h1 << KD_KEX_ST_TX_KEY_BUSY, 2 * JOB_BUDGET, "TX_KEY_BUSY", waited);
      sw.send_new(0, 5, 0, m);
      drain({what, " new key"});
      check_seq(1, what);
      check_both(what);
    endtask

    task test_rxkey();
      // around the tag compare and through the decrypt of a 256-byte job of about 560 cycles
      int offsets[9] = '{-1, 5, 60, 280, 300, 320, 450, 540, 900};
      byte unsigned held[$][$];
      kex_msg m;
      int first;
      start(292);
      // the old key's sequence numbers are far above the new ones, so a late floor write shows
      sw.load_keys(0, 5000, 4999);
      // every cycle of the closing flag's checks: the message passes under the old key or is a
      // key drop, never a tag drop
      for (int offset = 0; offset < 25; offset++) begin
        rekey(offset, 1, $sformatf("rxkey closing flag +%0d", offset));
        sw.load_keys(0, 6000 + 10 * offset, 5999 + 10 * offset);
      end
      foreach (offsets[k]) begin
        sw.send_new(0, 9, 0, m);
        drain("rxkey warm-up");
        rekey(offsets[k], 256, $sformatf("rxkey offset %0d", offsets[k]));
        sw.load_keys(0, 7000 + 100 * k, 6999 + 100 * k);
      end

      // a second receive load while the first waits for a running job replaces it
      begin
        byte unsigned key_1[32], key_2[32];
        bit refused;
        int waited;
        longint unsigned closed = rx_close_cycle[1];
        for (int k = 0; k < 32; k++) begin
          key_1[k] = 8'($urandom);
          key_2[k] = 8'($urandom);
        end
        sw.send_new(0, 256, 0, m);
        while (rx_close_cycle[1] == closed) @(posedge pclk);
        sw.idle(100);
        sw.key_load(1, 1, key_1, 100, refused);
        sw.key_load(1, 1, key_2, 200, refused);
        sw.wait_status_clear(1, 32'h1 << KD_KEX_ST_RX_KEY_BUSY, 6 * JOB_BUDGET, "RX_KEY_BUSY", waited);
        drain("rxkey twice");
        check_seq(1, "two receive loads, the second while the first waited");
        sw.key_load(0, 0, key_2, 201, refused);
        sw.wait_status_clear(0, 32'h1 << KD_KEX_ST_TX_KEY_BUSY, 2 * JOB_BUDGET, "TX_KEY_BUSY", waited);
        sw.send_new(0, 20, 0, m);
        drain("rxkey twice, new key");
        check_both("rxkey twice");
        sw.load_keys(0, 8000, 7999);
      end

      // jobs queued behind a long one: frames recorded muted, then sent back to back
      mute[0] = 1;
      first = recorded[0].size();
      sw.send_new(0, 256, 0, m);
      for (int k = 0; k < 3; k++) sw.send_new(0, 1, 0, m);
      wait_wire_frames(0, first + 4);
      drain("rxkey queued, recorded");
      mute[0] = 0;
      for (int k = 0; k < 4; k++) begin
        byte unsigned frame[$];
        frame = recorded[0][first+k];
        inject_frame(0, frame);
      end
      begin
        byte unsigned key[32];
        bit refused;
        int waited;
        longint unsigned words0 = rx_words[1];
        longint unsigned closed = rx_close_cycle[1];
        int total = 0;
        int dropped0 = resolved_dropped;
        for (int k = 0; k < 4; k++) total += (recorded[0][first+k].size() + 5) / 4;
        // B's own transmit jobs, requested as the long frame closes, hold the short frames' jobs
        // in the queue until after the load
        while (rx_close_cycle[1] == closed) @(posedge pclk);
        fork
          for (int k = 0; k < 3; k++) sw.send_when_free(1, 256, 0);
        join_none
        while (rx_words[1] < words0 + total) @(posedge pclk);
        for (int k = 0; k < exp_read[1].size(); k++) exp_read[1][k].optional = 1;
        for (int k = 0; k < 32; k++) key[k] = 8'($urandom);
        sw.key_load(1, 1, key, 0, refused);
        sw.wait_status_clear(1, 32'h1 << KD_KEX_ST_RX_KEY_BUSY, 6 * JOB_BUDGET, "RX_KEY_BUSY", waited);
        drain("rxkey queued");
        $display("rxkey queued: %0d of the three short messages dropped by the load",
                 resolved_dropped - dropped0);
        sw.key_load(0, 0, key, 1, refused);
        check(!refused, "rxkey queued: transmit load refused");
        sw.wait_status_clear(0, 32'h1 << KD_KEX_ST_TX_KEY_BUSY, 2 * JOB_BUDGET, "TX_KEY_BUSY", waited);
        sw.send_new(0, 200, 1, m);
        drain("rxkey queued, new key");
      end
      check_both("rxkey");
    endtask

    // -------------------------------------------------------------------------------------------
    // Zeroize during a hash-key job, a transmit job, a decrypt job and on the wire

    task check_zeroized(input int e, input string what);
      logic [31:0] s;
      bit err;
      int waited;
      sw.wait_status_clear(e, 32'h1 << KD_KEX_ST_ZEROIZE_BUSY, ZEROIZE_BUDGET + 8, "ZEROIZE_BUSY", waited);
      sw.idle(2 * JOB_BUDGET);
      sw.status(e, s);
      check((s & 32'h000F_FFFF) == 32'h0000_0001, $sformatf(
            "%s: %s STATUS %08x after zeroize, expected only FILL with slot 0", what, end_name(e), s));
      sw.rd_check(e, KD_KEX_SLOTS, 32'h0000_0001, {what, ", SLOTS"});
      sw.rd_check(e, KD_KEX_RX_INFO, 32'h0, {what, ", RX_INFO"});
      sw.rd_check(e, KD_KEX_RX_SEQ_LO, 32'h0, {what, ", RX_SEQ_LO"});
      sw.rd_check(e, KD_KEX_RX_SEQ_HI, 32'h0, {what, ", RX_SEQ_HI"});
      sw.rd_check(e, KD_KEX_RX_DATA, 32'h0, {what, ", RX_DATA"}, 1);
      check_seq(e, what);
      sw.rd_check(e, KD_KEX_CTRL, m_ctrl[e], {what, ", CTRL kept"});
      sw.rd_check(e, KD_KEX_TX_ID, m_tx_id[e], {what, ", TX_ID kept"});
      sw.rd_check(e, KD_KEX_RX_ID, m_rx_id[e], {what, ", RX_ID kept"});
      sw.rd_check(e, KD_KEX_IRQ_EN, m_irq_en[e], {what, ", IRQ_EN kept"});
      sw.refused_write(e, KD_KEX_SEND, 32'h0000_0001, 4'hF, 1, "send with no key after zeroize");
    endtask

    // messages accepted but not yet read are wiped: counted as accepted or, with their job still
    // running, as key drops
    int wiped;

    task zeroize_end(input int e, input bit by_register = 0);
      if (by_register) sw.wr(e, KD_KEX_CMD, CMD_ZEROIZE);
      else sw.pulse(e, "zeroize");
      while (exp_read[e].size() > 0) begin
        void'(exp_read[e].pop_front());
        allow(e, KD_KEX_CNT_RX_ACCEPTED);
        allow(e, KD_KEX_CNT_RX_DROP_KEY);
        alarm_may[e][KD_KEX_AL_RX_MSG] = 1;
        wiped++;
      end
      model_zeroize(e);
      for (int k = 0; k < exp_wire[e].size(); k++) exp_wire[e][k].lose_ok = 1;
      if (exp_wire[e].size() > 0) alarm_may[e][KD_KEX_AL_TX_FREED] = 1;
    endtask

    task test_zeroize();
      kex_msg m;
      bit refused;
      byte unsigned key[32];
      longint unsigned closed;
      int offsets[12] = '{0, 1, 2, 3, 4, 6, 8, 12, 20, 300, 600, 900};
      start(1168);
      sw.wr(0, KD_KEX_IRQ_EN, 32'h0000_5A5A);
      m_irq_en[0] = 32'h0000_5A5A;

      // during a hash-key job of each direction
      for (int k = 0; k < 32; k++) key[k] = 8'($urandom);
      sw.key_load(0, 0, key, 77, refused);
      zeroize_end(0);
      check_zeroized(0, "zeroize in a transmit hash-key job");
      sw.key_load(0, 1, key, 77, refused);
      zeroize_end(0);
      check_zeroized(0, "zeroize in a receive hash-key job");
      sw.load_keys(0, 1, 0);
      sw.load_keys(1, 1, 0);
      sw.send_new(0, 100, 0, m);
      sw.send_new(1, 100, 0, m);
      drain("after zeroize in hash-key jobs");

      // during a transmit job: the message never reaches the wire
      sw.send_new(0, 256, 1, m);
      sw.idle(40);
      zeroize_end(0);
      count(0, KD_KEX_CNT_TX_LOST);
      alarm_must[0][KD_KEX_AL_TX_FREED] = 1;
      check_zeroized(0, "zeroize in a transmit job");
      exp_wire[0].delete();
      sw.load_keys(0, 1, 0);
      sw.load_keys(1, 1, 0);

      // during a decrypt job at B
      foreach (offsets[k]) begin
        longint unsigned counted_before;
        counted_before = exp_cnt[1][KD_KEX_CNT_RX_DROP_KEY] + exp_cnt[1][KD_KEX_CNT_RX_ACCEPTED];
        reader_on[1] = 0;
        closed = rx_close_cycle[1];
        sw.send_new(0, (offsets[k] < 100) ? 1 : 256, 0, m);
        while (rx_close_cycle[1] == closed) @(posedge pclk);
        while (cycle < rx_close_cycle[1] + offsets[k]) @(posedge pclk);
        wiped = 0;
        zeroize_end(1, k == 1);
        check(wiped == 1, $sformatf("zeroize in a decrypt job: the model had %0d messages waiting", wiped));
        check_zeroized(1, $sformatf("zeroize %0d cycles after the closing flag", offsets[k]));
        reader_on[1] = 1;
        check_counters(1, "zeroize in a decrypt job");
        check(exp_cnt[1][KD_KEX_CNT_RX_DROP_KEY] + exp_cnt[1][KD_KEX_CNT_RX_ACCEPTED] == counted_before + 1,
              "zeroize in a decrypt job: the message was not counted exactly once, accepted or dropped");
        sw.load_keys(0, m_tx_seq[0], 0);
        drain("after zeroize in a decrypt job");
      end

      // around the take of the word with the closing flag: sent, or lost with an abort, never both
      begin
        int sent_before = 0, lost_before = 0;
        for (int delay = 0; delay < 5 * period_x10 / 20; delay += period_x10 / 120) begin
          longint unsigned start_cycle;
          int frames0 = wire_frames[0];
          int aborts0 = wire_aborts[0];
          sw.send_new(0, 1, 0, m);
          start_cycle = cycle;
          while (!(in_frame[0] || taken_bytes[0] > 0) && cycle - start_cycle < 5000) @(posedge pclk);
          // the take that leaves at most eight bytes: the closing flag is in one of the next two
          while (taken_bytes[0] < m.coded.size() - 8 && cycle - start_cycle < 5000) @(posedge pclk);
          check(cycle - start_cycle < 5000, "zeroize near the closing flag: the message was never taken");
          sw.idle(delay);
          zeroize_end(0);
          check_zeroized(0, $sformatf("zeroize %0d cycles before the closing flag's take", delay));
          wait_line_quiet(0);
          check(exp_wire[0].size() == 0, $sformatf(
                "zeroize near the closing flag, delay %0d: the message neither ended nor aborted", delay));
          if (wire_frames[0] > frames0) begin
            sent_before++;
            check(close_take[0] <= zeroize_cycle[0] + 1, $sformatf(
                  "zeroize near the closing flag, delay %0d: the closing flag was taken %0d cycles after the zeroize",
                  delay, close_take[0] - zeroize_cycle[0]));
          end
          if (wire_aborts[0] > aborts0) lost_before++;
          sw.load_keys(0, m_tx_seq[0] + 1, m_tx_seq[0]);
          drain($sformatf("zeroize near the closing flag, delay %0d", delay));
          check_both($sformatf("zeroize near the closing flag, delay %0d", delay));
        end

        $display("zeroize near the closing flag: %0d sent, %0d lost", sent_before, lost_before);
      end

      // a word that ends in an escape, then the zeroize: the abort must still be one on the line
      // A type of 0x7E is stuffed, which moves the escapes of the payload by one byte.
      for (int attempt = 0; attempt < 2; attempt++) begin
        longint unsigned start_cycle;
        bit accepted;
        m = new;
        m.len = 64;
        m.mtype = attempt ? KD_KEX_FLAG : 8'h00;
        m.stuff_worst = 1;
        sw.send(0, m, accepted);
        start_cycle = cycle;
        while (!(taken_bytes[0] > 20 && taken_last[0] == KD_KEX_ESC) && exp_wire[0].size() > 0 &&
               cycle - start_cycle < 40000)
          @(posedge pclk);
        if (exp_wire[0].size() == 0) begin
          check(attempt == 0, "zeroize after an escape: no word ended in an escape");
          continue;
        end
        zeroize_end(0);
        check_zeroized(0, "zeroize after a word that ends in an escape");
        wait_line_quiet(0);
        check(exp_wire[0].size() == 0, "zeroize after an escape: the message neither ended nor aborted");
        sw.load_keys(0, m_tx_seq[0] + 1, m_tx_seq[0]);
        drain("zeroize after an escape");
        check_both("zeroize after an escape");
        break;
      end

      // on the wire: an abort, TX_LOST at A, an abort drop at B
      sw.send_new(0, 256, 2, m);
      m.lose_ok = 1;
      while (!in_frame[0]) @(posedge pclk);
      sw.idle(20 * period_x10 / 10);
      zeroize_end(0);
      check_zeroized(0, "zeroize on the wire");
      check(exp_wire[0].size() == 0, "zeroize on the wire: no abort seen");
      wait_line_quiet(0);
      check_both("zeroize");

      // a receive load while ZEROIZE_BUSY is set waits for the zeroize, and a frame that starts
      // during the zeroize is a key drop whatever else is wrong with it
      begin
        byte unsigned key[32], raw[$], out[$];
        logic [31:0] s;
        bit refused;
        int waited;
        for (int k = 0; k < 32; k++) key[k] = 8'($urandom);
        model_frame_raw(key, m_tx_id[0], 8'h44, 3, 20, raw);
        raw[raw.size()-1] ^= 8'h01;
        stuff(raw, out);
        zeroize_end(1);
        inject_frame(0, out);
        sw.key_load(1, 1, key, 0, refused);
        while (!rx_open[1] && inject_words[0].size() > 0) @(posedge pclk);
        sw.status(1, s);
        if (s[KD_KEX_ST_ZEROIZE_BUSY]) rx_key_drop_frame[1] = 1;
        else $display("zeroize: the zeroize ended before the frame started, the key drop rule not reached");
        sw.wait_status_clear(1, 32'h1 << KD_KEX_ST_ZEROIZE_BUSY, ZEROIZE_BUDGET + 8, "ZEROIZE_BUSY", waited);
        sw.wait_status_clear(1, 32'h1 << KD_KEX_ST_RX_KEY_BUSY, 2 * JOB_BUDGET, "RX_KEY_BUSY", waited);
        sw.status(1, s);
        check(s[KD_KEX_ST_RX_KEY_VALID], $sformatf(
              "zeroize: a receive load during ZEROIZE_BUSY was not installed after it (STATUS %08x)", s));
        wait_line_quiet(0);
        sw.key_load(0, 0, key, 1, refused);
        sw.wait_status_clear(0, 32'h1 << KD_KEX_ST_TX_KEY_BUSY, 2 * JOB_BUDGET, "TX_KEY_BUSY", waited);
        sw.send_new(0, 20, 0, m);
        drain("receive load during zeroize");
        check_both("receive load during zeroize");
      end

      // KEX_CMD with RELEASE as well zeroizes alone, and is never refused
      sw.load_keys(1, 1, 0);
      begin
        logic [31:0] s;
        bit err;
        logic [31:0] rdata;
        sw.access(1, 1'b1, KD_KEX_CMD, CMD_ZEROIZE | CMD_RELEASE, 4'hF, rdata, err);
        sw.status(1, s);
        check(!err && s[KD_KEX_ST_ZEROIZE_BUSY] && !s[KD_KEX_ST_TX_KEY_VALID], $sformatf(
              "zeroize: KEX_CMD 00000003 gave pslverr %0d, then STATUS %08x, expected a zeroize",
              err, s));
        if (!err) model_zeroize(1);
        else sw.pulse(1, "zeroize");
        if (err) model_zeroize(1);
        check_zeroized(1, "zeroize by KEX_CMD with both bits");
      end

      // both directions again
      sw.load_keys(0, 1, 0);
      sw.load_keys(1, 1, 0);
      sw.send_new(0, 64, 0, m);
      sw.send_new(1, 64, 0, m);
      drain("after zeroize");
      check_both("after zeroize");
    endtask

    // -------------------------------------------------------------------------------------------
    // Transmit load near the top, sends until refusal

    task test_seqtop();
      kex_msg m;
      bit accepted;
      start(1168);
      sw.load_keys(0, ALL_ONES - 3, ALL_ONES - 4);
      // three sends back to back, before any job has run
      for (int k = 0; k < 3; k++) sw.send_new(0, 1 + 80 * k, 0, m);
      check_seq(0, "three sends below the top");
      for (int k = 0; k < 3; k++) begin
        m = new;
        m.len = 4;
        m.mtype = 8'hEE;
        fill_payload(m.plain, 4, 0);
        sw.wr(0, KD_KEX_TX_DATA, 32'h0102_0304);
        sw.refused_write(0, KD_KEX_SEND, {16'h00EE, 16'h0004}, 4'hF, 1, "send at sequence number all ones");
      end
      check_seq(0, "after sends refused at the top");
      drain("seqtop", 800000);
      check_both("seqtop");
      check_seq(1, "floor at the top");
    endtask

    // -------------------------------------------------------------------------------------------
    // Injected errors in both slot RAMs

    task wait_on_wire(input int e);
      logic [31:0] s;
      longint unsigned start_cycle = cycle;
      do sw.status(e, s); while (!s[KD_KEX_ST_TX_ON_WIRE] && cycle - start_cycle < 20000);
      check(s[KD_KEX_ST_TX_ON_WIRE], $sformatf("%s: TX_ON_WIRE never set", end_name(e)));
    endtask

    task wait_rx_pos(input int r, input int pos);
      longint unsigned start_cycle = cycle;
      while (!(rx_open[r] && rx_frame_bytes[r] >= pos) && cycle - start_cycle < 200000) @(posedge pclk);
    endtask

    task test_ecc();
      kex_msg m, big;
      logic [31:0] s;
      start(1168);

      // double error in a committed slot that waits behind a message on the wire
      sw.send_new(0, 256, 0, big);
      wait_on_wire(0);
      sw.send_new(0, 64, 0, m);
      sw.pulse(0, "inj_tx_double");
      m.lose_ok = 1;
      m.lost_counter = KD_KEX_CNT_TX_DROP_ECC;
      drain("ecc transmit double");
      check(wire_aborts[0] == 1, $sformatf("ecc: %0d aborts on the wire, expected 1", wire_aborts[0]));
      count(0, KD_KEX_CNT_ECC_UNCORR);
      sw.send_new(0, 10, 0, m);
      drain("ecc after the abort");
      check_both("ecc transmit double");

      // single error in a committed slot: corrected once by the framer
      sw.send_new(0, 256, 0, big);
      wait_on_wire(0);
      sw.send_new(0, 64, 1, m);
      sw.pulse(0, "inj_tx_single");
      drain("ecc transmit single");
      count(0, KD_KEX_CNT_ECC_CORR);
      check_both("ecc transmit single");

      // single error in a received frame: read by the hash and the decrypt
      sw.send_new(0, 128, 0, m);
      wait_rx_pos(1, 40);
      sw.pulse(1, "inj_rx_single");
      drain("ecc receive single");
      count(1, KD_KEX_CNT_ECC_CORR, 2);
      check_both("ecc receive single");

      // double error in a received frame: the job drops it
      reader_on[1] = 0;
      sw.send_new(0, 128, 0, m);
      wait_rx_pos(1, 40);
      sw.pulse(1, "inj_rx_double");
      while (exp_read[1].size() == 0) @(posedge pclk);
      exp_read[1][0].drop_counter = KD_KEX_CNT_RX_DROP_ECC;
      resolve_dropped(1);
      count(1, KD_KEX_CNT_ECC_UNCORR);
      sw.idle(2 * JOB_BUDGET);
      reader_on[1] = 1;
      drain("ecc receive double");
      check_both("ecc receive double");

      // double error in the plaintext written back: software sees RX_DAMAGED
      reader_on[1] = 0;
      sw.send_new(0, 64, 0, m);
      wait_rx_pos(1, 12 + 64 + 8);
      sw.pulse(1, "inj_rx_double");
      damaged_ok[1] = 1;
      reader_on[1] = 1;
      drain("ecc damaged");
      damaged_ok[1] = 0;
      check(damaged_seen[1] == 1, $sformatf("ecc: RX_DAMAGED seen %0d times, expected once", damaged_seen[1]));
      count(1, KD_KEX_CNT_ECC_UNCORR);
      begin
        logic [31:0] s;
        sw.status(1, s);
        check(!s[KD_KEX_ST_RX_DAMAGED], $sformatf("ecc: RX_DAMAGED still set after the RELEASE (STATUS %08x)", s));
      end
      check_both("ecc damaged");
    endtask

    // -------------------------------------------------------------------------------------------
    // The first message read after a zeroize: the prefetch reads its word 0 once

    task test_zeroecc();
      kex_msg m;
      start(1168);
      zeroize_end(1);
      check_zeroized(1, "zeroecc");
      sw.load_keys(0, m_tx_seq[0], 0);
      check_both("zeroecc after the zeroize");

      // a double error in word 0 of the plaintext is counted once, when the read slot is armed
      reader_on[1] = 0;
      sw.send_new(0, 64, 0, m);
      wait_rx_pos(1, 12 + 64 + 8);
      sw.pulse(1, "inj_rx_double");
      damaged_ok[1] = 1;
      reader_on[1] = 1;
      drain("zeroecc");
      damaged_ok[1] = 0;
      check(damaged_seen[1] == 1, $sformatf("zeroecc: RX_DAMAGED seen %0d times, expected once",
                                            damaged_seen[1]));
      count(1, KD_KEX_CNT_ECC_UNCORR);
      check_both("zeroecc");
    endtask

    // -------------------------------------------------------------------------------------------
    // Frames whose length disagrees with the header, and a long run without a flag

    function void stuff(ref byte unsigned raw[$], ref byte unsigned out[$]);
      out.delete();
      foreach (raw[k]) begin
        if (raw[k] == KD_KEX_FLAG || raw[k] == KD_KEX_ESC) begin
          out.push_back(KD_KEX_ESC);
          out.push_back(raw[k] ^ KD_KEX_ESC_XOR);
        end else begin
          out.push_back(raw[k]);
        end
      end
    endfunction

    task inject_raw(input int d, ref byte unsigned raw[$]);
      byte unsigned out[$];
      stuff(raw, out);
      inject_frame(d, out);
    endtask

    task test_lenmis();
      kex_msg m, held;
      byte unsigned raw[$], bad[$];
      logic [31:0] slots_before, slots_after;
      bit err;
      start(292);

      // one message waits in a receive slot throughout
      reader_on[1] = 0;
      sw.send_new(0, 200, 1, held);
      wait_sent(0);
      wait_line_quiet(0);
      sw.idle(2 * JOB_BUDGET);
      sw.rd(1, KD_KEX_SLOTS, slots_before, err);
      mute[0] = 1;

      // a valid frame of 40 bytes to cut and stretch
      model_frame_raw(m_tx_key[0], m_tx_id[0], 8'h11, m_tx_seq[0] + 5, 40, raw);

      // longer than the header: 10 more payload bytes
      bad = raw;
      for (int k = 0; k < 10; k++) bad.insert(12 + 40, 8'($urandom));
      inject_raw(0, bad);

      // shorter: 15 payload bytes missing
      bad = raw;
      for (int k = 0; k < 15; k++) bad.delete(12);
      inject_raw(0, bad);

      // header length 0 and 300
      bad = raw;
      bad[2] = 0;
      bad[3] = 0;
      inject_raw(0, bad);
      bad[2] = 8'h01;
      bad[3] = 8'h2C;
      inject_raw(0, bad);

      // 300 bytes with no flag under a header of 256
      bad = raw;
      bad[2] = 8'h01;
      bad[3] = 8'h00;
      while (bad.size() < 300) bad.push_back(8'($urandom));
      inject_raw(0, bad);

      // too short to be a frame, two flags, a bad FCS, an abort and a gap inside a frame
      bad.delete();
      for (int k = 0; k < 10; k++) bad.push_back(8'(k + 1));
      inject_raw(0, bad);
      bad.delete();
      inject_frame(0, bad);
      bad = raw;
      bad[bad.size()-1] ^= 8'h40;
      inject_raw(0, bad);
      begin
        byte unsigned out[$];
        stuff(raw, out);
        out.insert(30, KD_KEX_FLAG);
        out.insert(30, KD_KEX_ESC);
        inject_frame(0, out);
      end
      // a whole frame followed by an abort instead of its closing flag, the abort's two bytes in one
      // word and then split over two words
      for (int split = 0; split < 2; split++) begin
        byte unsigned out[$], bytes[$];
        stuff(raw, out);
        bytes.push_back(KD_KEX_FLAG);
        foreach (out[k]) bytes.push_back(out[k]);
        while ((bytes.size() % 4) != (split ? 3 : 0)) bytes.insert(0, KD_KEX_FLAG);
        bytes.push_back(KD_KEX_ESC);
        bytes.push_back(KD_KEX_FLAG);
        while (bytes.size() % 4 != 0) bytes.push_back(KD_KEX_FLAG);
        for (int k = 0; k < bytes.size(); k += 4) begin
          inject_words[0].push_back({bytes[k], bytes[k+1], bytes[k+2], bytes[k+3]});
          inject_gaps[0].push_back(1'b0);
        end
      end

      // an abort right after an escape: 0x7D 0x7D is a data byte, so the 0x7E closes a short frame
      begin
        byte unsigned out[$];
        bad = raw;
        while (bad.size() > 20) void'(bad.pop_back());
        stuff(bad, out);
        out.push_back(KD_KEX_ESC);
        out.push_back(KD_KEX_ESC);
        out.push_back(KD_KEX_FLAG);
        inject_frame(0, out);
      end
      wait_line_quiet(0);
      begin
        byte unsigned out[$];
        stuff(raw, out);
        inject_frame(0, out, 6);
      end
      wait_line_quiet(0);
      sw.idle(2 * JOB_BUDGET);

      sw.rd(1, KD_KEX_SLOTS, slots_after, err);
      check(slots_after == slots_before, $sformatf("lenmis: receive slots %08x, before %08x",
                                                   slots_after, slots_before));
      mute[0] = 0;
      reader_on[1] = 1;
      drain("lenmis held message");
      sw.send_new(0, 33, 0, m);
      drain("lenmis after");
      check(exp_cnt[1][KD_KEX_CNT_DROP_LEN] >= 6, $sformatf(
            "lenmis: the model counts %0d length drops, the test meant 6",
            exp_cnt[1][KD_KEX_CNT_DROP_LEN]));
      check_both("lenmis");
    endtask

    // -------------------------------------------------------------------------------------------
    // Drop causes, alarms, interrupt and snapshots

    task check_irq(input int e, input string what);
      logic [31:0] alarm;
      bit err;
      sw.rd(e, KD_KEX_ALARM, alarm, err);
      sw.idle(2);
      check(irq[e] == |(alarm[14:0] & m_irq_en[e][14:0]), $sformatf(
            "%s: %s irq %0d with ALARM %04x and IRQ_EN %04x", what, end_name(e), irq[e], alarm,
            m_irq_en[e]));
    endtask

    task test_drops();
      kex_msg m;
      logic [31:0] value;
      bit err;
      start(1168);
      sw.wr(1, KD_KEX_IRQ_EN, 32'h0000_7FFF);
      m_irq_en[1] = 32'h7FFF;
      check_irq(1, "drops, idle");

      // FCS: the reserved header byte
      corrupt_frame(0, 1, 8'h10);
      send_typed(0, 60, 8'h21);
      drain("drop FCS");
      check_irq(1, "drop FCS");

      // tag
      sw.pulse(0, "inj_tag");
      m = new;
      m.len = 50;
      m.mtype = 8'h33;
      fill_payload(m.plain, 50, 0);
      send_flipped(0, m);
      drain("drop tag");
      check_irq(1, "drop tag");

      // abort by a gap in mid-frame
      sw.send_new(0, 120, 0, m);
      while (!in_frame[0]) @(posedge pclk);
      sw.idle(5 * period_x10 / 10);
      gap_next[0] = 1;
      drain("drop gap");
      check_irq(1, "drop gap");

      // no receive key: zeroize B, then a frame
      zeroize_end(1);
      sw.idle(ZEROIZE_BUDGET + 20);
      sw.send_new(0, 20, 0, m);
      drain("drop no key");
      check_irq(1, "drop no key");
      check_both("drops");

      // underrun: the crossing holds back its takes while the line is idle
      take_block[0] = 1;
      sw.idle(4 * period_x10 / 10);
      take_block[0] = 0;
      sw.idle(2 * period_x10 / 10);
      count(0, KD_KEX_CNT_UNDERRUN, underruns[0]);
      check(underruns[0] > 0, "drops: no underrun made");
      underruns[0] = 0;

      // snapshot holds, snapshot-clear restarts
      sw.pulse(0, "snap");
      sw.rd(0, KD_KEX_CNT_BASE + 8'(4 * KD_KEX_CNT_TX_SENT), value, err);
      check(value == exp_cnt[0][KD_KEX_CNT_TX_SENT], "snapshot: TX_SENT");
      sw.send_new(0, 8, 0, m);
      drain("snapshot hold");
      sw.rd_check(0, KD_KEX_CNT_BASE + 8'(4 * KD_KEX_CNT_TX_SENT), value, "TX_SENT held until the next snapshot");
      sw.pulse(0, "snap_clear");
      sw.rd_check(0, KD_KEX_CNT_BASE + 8'(4 * KD_KEX_CNT_TX_SENT), value + 1, "TX_SENT copied by SNAPSHOT_CLEAR");
      for (int k = 0; k < CNTS; k++) exp_cnt[0][k] = 0;
      sw.pulse(0, "snap");
      sw.rd_check(0, KD_KEX_CNT_BASE + 8'(4 * KD_KEX_CNT_TX_SENT), 0, "TX_SENT after SNAPSHOT_CLEAR");
      sw.load_keys(0, m_tx_seq[0], model_floor(0));
      sw.send_new(0, 8, 0, m);
      drain("after snapshot clear");
      check_both("snapshots");
    endtask

    task send_flipped(input int e, input kex_msg m);
      bit accepted;
      int words = (m.len + 3) / 4;
      for (int w = 0; w < words; w++) begin
        logic [31:0] data = 0;
        for (int k = 0; k < 4; k++) data[31-8*k-:8] = (4 * w + k < m.len) ? m.plain[4*w+k] : 8'h00;
        sw.wr(e, KD_KEX_TX_DATA, data);
      end
      m.seq = m_tx_seq[e];
      m.sent_at = cycle;
      model_frame(m_tx_key[e], m_tx_id[e], m.mtype, m.seq, m.plain, 1, m.coded);
      sw.wr(e, KD_KEX_SEND, {8'd0, m.mtype, 7'd0, 9'(m.len)});
      m_tx_seq[e]++;
      exp_wire[e].push_back(m);
    endtask

    // -------------------------------------------------------------------------------------------
    // Overrun: a receiver that does not release

    task test_overrun();
      kex_msg m;
      logic [31:0] s;
      start(1168);
      reader_on[1] = 0;
      for (int k = 0; k < 6; k++) sw.send_when_free(0, 20 + k, 0);
      wait_sent(0);
      wait_line_quiet(0);
      sw.idle(JOB_BUDGET);
      sw.status(1, s);
      check(s[KD_KEX_ST_RX_READY] && s[11:9] == 4, $sformatf("overrun: STATUS %08x, four messages expected", s));
      // an overrun frame counts as an overrun whatever else is wrong with it
      begin
        byte unsigned raw[$], out[$];
        model_frame_raw(m_tx_key[0], m_tx_id[0], 8'h11, m_tx_seq[0] + 3, 30, raw);
        raw[3] = 8'h00;
        stuff(raw, out);
        inject_frame(0, out);
        model_frame_raw(m_tx_key[0], m_tx_id[0], 8'h12, m_tx_seq[0] + 4, 30, raw);
        stuff(raw, out);
        inject_frame(0, out, 4);
        wait_line_quiet(0);
      end
      for (int k = 0; k < 4; k++) begin
        bit got;
        sw.read_message(1, got);
        check(got, $sformatf("overrun: message %0d of 4 not READY at the first access after the RELEASE", k));
      end
      reader_on[1] = 1;
      drain("overrun");
      sw.send_new(0, 20, 0, m);
      drain("after overrun");
      check(exp_cnt[1][KD_KEX_CNT_DROP_OVERRUN] == 4, $sformatf(
            "overrun: the model counts %0d overruns, the test meant 4", exp_cnt[1][KD_KEX_CNT_DROP_OVERRUN]));
      check_both("overrun");
    endtask

    // -------------------------------------------------------------------------------------------
    // Refused accesses change nothing

    task test_refusals();
      kex_msg m;
      logic [31:0] s0, s1;
      bit refused;
      bit accepted;
      byte unsigned key[32];
      start(1168);

      // general rules in the window
      sw.rd_check(0, 8'h48, 0, "unmapped", 1);
      sw.rd_check(0, 8'hC0, 0, "unmapped", 1);
      sw.rd_check(0, 8'hFC, 0, "unmapped", 1);
      sw.refused_write(0, 8'h7C, 32'h1, 4'hF, 0, "write to an unmapped offset");
      sw.refused_write(0, KD_KEX_STATUS, 32'hFFFF_FFFF, 4'hF, 0, "write to STATUS");
      sw.refused_write(0, KD_KEX_TX_SEQ_LO, 32'hFFFF_FFFF, 4'hF, 0, "write to TX_SEQ_LO");
      sw.refused_write(0, KD_KEX_CNT_BASE, 32'hFFFF_FFFF, 4'hF, 0, "write to a counter");
      sw.rd_check(0, KD_KEX_CMD, 0, "read of CMD", 1);
      sw.rd_check(0, KD_KEX_SEND, 0, "read of SEND", 1);
      sw.rd_check(0, KD_KEX_TX_DATA, 0, "read of TX_DATA", 1);
      sw.refused_write(0, KD_KEX_CTRL, 32'h0, 4'h1, 0, "CTRL write with pstrb 1");
      sw.rd_check(0, KD_KEX_CTRL, m_ctrl[0], "CTRL after a partial write");
      sw.refused_write(0, KD_KEX_TX_ID, 32'h0, 4'h7, 0, "TX_ID write with pstrb 7");
      sw.rd_check(0, KD_KEX_TX_ID, m_tx_id[0], "TX_ID after a partial write");
      sw.rd_check(0, KD_KEX_RX_DATA, 0, "RX_DATA with no read slot", 1);
      sw.refused_write(0, KD_KEX_CMD, 32'h0, 4'hF, 0, "KEX_CMD with no bit");
      sw.refused_write(0, KD_KEX_CMD, CMD_RELEASE, 4'hF, 0, "RELEASE with no read slot");

      // data port and send
      sw.status(0, s0);
      sw.refused_write(0, KD_KEX_TX_DATA, 32'hAAAA_AAAA, 4'hE, 1, "data port write with pstrb E");
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0000, 4'hF, 1, "send of length 0");
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0001, 4'hF, 1, "send with no word written");
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0101, 4'hF, 1, "send of length 257");
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_01FF, 4'hF, 1, "send of length 511");
      sw.wr(0, KD_KEX_TX_DATA, 32'h0102_0304);
      sw.wr(0, KD_KEX_TX_DATA, 32'h0506_0708);
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0009, 4'hF, 1, "send of 9 bytes after 2 words");
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0004, 4'h3, 1, "send with pstrb 3");
      sw.status(0, s1);
      check(s1 == s0, $sformatf("refusals: STATUS %08x after refused accesses, %08x before", s1, s0));
      check_seq(0, "after refused sends");

      // the two words written are the message: the refused write did not take an address
      m = new;
      m.len = 8;
      m.mtype = 8'h42;
      for (int k = 0; k < 8; k++) m.plain.push_back(8'(k + 1));
      m.seq = m_tx_seq[0];
      m.sent_at = cycle;
      model_frame(m_tx_key[0], m_tx_id[0], m.mtype, m.seq, m.plain, 0, m.coded);
      sw.wr(0, KD_KEX_SEND, 32'h0042_0008);
      m_tx_seq[0]++;
      exp_wire[0].push_back(m);
      drain("refusals, first message");

      // a full fill slot
      for (int w = 0; w < 64; w++) sw.wr(0, KD_KEX_TX_DATA, 32'h7E7D_7E7D);
      sw.refused_write(0, KD_KEX_TX_DATA, 32'h1111_1111, 4'hF, 1, "65th data port write");
      m = new;
      m.len = 256;
      m.mtype = 8'h43;
      for (int k = 0; k < 256; k++) m.plain.push_back((k % 2) ? 8'h7D : 8'h7E);
      m.seq = m_tx_seq[0];
      m.sent_at = cycle;
      model_frame(m_tx_key[0], m_tx_id[0], m.mtype, m.seq, m.plain, 0, m.coded);
      sw.wr(0, KD_KEX_SEND, 32'h0043_0100);
      m_tx_seq[0]++;
      exp_wire[0].push_back(m);

      // a transmit load while a message is queued
      for (int k = 0; k < 32; k++) key[k] = 8'($urandom);
      sw.key_load(0, 0, key, 99, refused);
      check(refused, "refusals: transmit key load not refused with a message queued");
      drain("refusals, full slot");
      check_seq(0, "after a refused key load");

      // a send while the hash key is computed, and while zeroize runs
      sw.wr(0, KD_KEX_TX_DATA, 32'h0102_0304);
      sw.key_load(0, 0, key, 500, refused);
      check(!refused, "refusals: transmit key load refused with the queue empty");
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0004, 4'hF, 1, "send during TX_KEY_BUSY");
      check_seq(0, "send during TX_KEY_BUSY");
      zeroize_end(0);
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0004, 4'hF, 1, "send during ZEROIZE_BUSY");
      sw.idle(ZEROIZE_BUDGET + 20);
      sw.wr(0, KD_KEX_TX_DATA, 32'h0102_0304);
      sw.refused_write(0, KD_KEX_SEND, 32'h0000_0004, 4'hF, 1, "send with no key");
      check_both("refusals");
    endtask

    // -------------------------------------------------------------------------------------------
    // Enables switched off in mid-message, and line_ready low in mid-message

    task wait_mid_message(input int d);
      while (!in_frame[d]) @(posedge pclk);
      sw.idle(10 * period_x10 / 10);
    endtask

    task test_enables();
      kex_msg m, m2;
      start(1168);

      // transmit enable off: the message is lost, the queued one waits
      sw.send_new(0, 200, 0, m);
      sw.send_new(0, 30, 0, m2);
      wait_mid_message(0);
      sw.set_ctrl(0, 2'b10);
      m.lose_ok = 1;
      sw.idle(30 * period_x10 / 10);
      check(exp_wire[0].size() == 2, "enables: a message left with TX_EN clear");
      sw.set_ctrl(0, 2'b11);
      drain("tx enable off");
      check(wire_aborts[0] == 1, $sformatf("enables: %0d aborts after TX_EN set again, expected 1",
                                           wire_aborts[0]));
      check_both("tx enable off");

      // receive enable off: the frame in the deframer is an abort drop
      sw.send_new(0, 200, 1, m);
      while (!rx_open[1]) @(posedge pclk);
      sw.idle(10 * period_x10 / 10);
      sw.set_ctrl(1, 2'b01);
      sw.idle(10 * period_x10 / 10);
      // set again in mid-frame: the deframer hunts for a flag, and the tail counts nothing
      sw.set_ctrl(1, 2'b11);
      wait_sent(0);
      wait_line_quiet(0);
      sw.send_new(0, 20, 0, m);
      drain("rx enable off");
      check_both("rx enable off");

      // line_ready low at the sender: TX_LOST, and an abort first when it returns
      sw.send_new(0, 200, 2, m);
      m.lose_ok = 1;
      wait_mid_message(0);
      line_ready[0] = 0;
      sw.idle(3 * period_x10 / 10);
      line_ready[0] = 1;
      wait_sent(0);
      check(wire_aborts[0] == 2, $sformatf("enables: %0d aborts after line_ready returned, expected 2 in all",
                                           wire_aborts[0]));
      sw.send_new(0, 20, 0, m);
      drain("line_ready low at the sender");
      check_both("line_ready low at the sender");

      // line_ready low at the receiver: a gap
      sw.send_new(0, 200, 0, m);
      while (!rx_open[1]) @(posedge pclk);
      sw.idle(10 * period_x10 / 10);
      line_ready[1] = 0;
      sw.idle(2 * period_x10 / 10);
      line_ready[1] = 1;
      drain("line_ready low at the receiver");
      check_both("line_ready low at the receiver");
    endtask

    // -------------------------------------------------------------------------------------------
    // Management reset, and sequence numbers and floors after traffic and after reset

    task first_access_after_reset(input int e, input string what);
      logic [31:0] s;
      bit err;
      int waited;
      @(posedge pclk);
      #1;
      presetn[e] = 1'b0;
      line_ready[e] = 1'b0;
      repeat (3) @(posedge pclk);
      model_reset(e);
      wire_reset(e);
      rx_reset(e);
      #1;
      presetn[e] = 1'b1;
      // The transfer starts in the first cycle after the release, so its access phase, which is
      // what reg_req carries, is the second.
      bus[e].get(1);
      @(posedge pclk);
      #1;
      reg_req[e] = 1'b1;
      reg_write[e] = 1'b0;
      reg_addr[e] = KD_KEX_STATUS;
      reg_strb[e] = 4'h0;
      @(negedge pclk);
      s = reg_rdata[e];
      err = reg_err[e];
      @(posedge pclk);
      #1;
      reg_req[e] = 1'b0;
      bus[e].put(1);
      check(!err && s == 32'h0000_0001, $sformatf(
            "%s: %s first access after reset read STATUS %08x err %0d, expected 00000001",
            what, end_name(e), s, err));
      sw.wr(e, KD_KEX_CTRL, 32'h3);
      m_ctrl[e] = 32'h3;
      sw.rd_check(e, KD_KEX_CTRL, 32'h3, "CTRL written right after reset");
      check_seq(e, {what, ", sequence numbers after reset"});
      for (int k = 0; k < CNTS; k++) begin
        sw.rd_check(e, KD_KEX_CNT_BASE + 8'(4 * k), 0, $sformatf("%s after reset", cnt_name[k]));
      end
      sw.rd_check(e, KD_KEX_SLOTS, 32'h1, "SLOTS after reset");
      sw.rd_check(e, KD_KEX_ALARM, 32'h0, "ALARM after reset");
      check(irq[e] == 1'b0, $sformatf("%s: irq high after reset", end_name(e)));
      line_up(e);
    endtask

    task test_reset();
      kex_msg m;
      start(1168);
      for (int k = 0; k < 3; k++) begin
        sw.send_new(0, 40, 0, m);
        sw.send_new(1, 40, 0, m);
      end
      drain("reset, traffic");
      for (int e = 0; e < ENDS; e++) check_seq(e, "after traffic");
      check_both("reset, traffic");

      // the interrupt is up when the reset comes
      for (int e = 0; e < ENDS; e++) begin
        sw.wr(e, KD_KEX_IRQ_EN, 32'h7FFF);
        m_irq_en[e] = 32'h7FFF;
        sw.refused_write(e, KD_KEX_SEND, 32'h0, 4'hF, 1, "send of length 0");
        sw.idle(2);
        check(irq[e] == 1'b1, $sformatf("%s: irq low with REFUSED set and enabled", end_name(e)));
      end

      // B reset while a message arrives
      sw.send_new(0, 200, 0, m);
      wait_mid_message(0);
      while (!rx_open[1]) @(posedge pclk);
      first_access_after_reset(1, "reset at the receiver");
      drain("reset at the receiver");
      sw.set_ids(1, m_rx_id[0], m_tx_id[0]);
      // software restarts above where the sender stands
      sw.rd_check(0, KD_KEX_TX_SEQ_LO, m_tx_seq[0][31:0], "sender's sequence number");
      sw.load_keys(0, m_tx_seq[0], m_tx_seq[0] - 1);
      sw.load_keys(1, model_floor(1) + 1, model_floor(1));
      sw.send_new(0, 30, 0, m);
      sw.send_new(1, 30, 0, m);
      drain("after reset at the receiver");

      // A reset while it sends
      sw.send_new(0, 200, 0, m);
      m.lose_ok = 1;
      wait_mid_message(0);
      first_access_after_reset(0, "reset at the sender");
      wait_line_quiet(0);
      sw.set_ids(0, m_rx_id[1], m_tx_id[1]);
      check_seq(1, "far end after the sender's reset");
      sw.load_keys(0, model_floor(0) + 1, model_floor(0));
      sw.load_keys(1, m_tx_seq[1], m_tx_seq[1] - 1);
      sw.send_new(0, 30, 0, m);
      sw.send_new(1, 30, 0, m);
      drain("after reset at the sender");
      check_both("reset");
    endtask

    // -------------------------------------------------------------------------------------------
    // A transmit load while a receive job runs, double errors met by the prefetch and by the
    // framer behind an escape, and a counter at the top

    // an engine write granted into the RAM of one direction, seen in mid-cycle
    function bit engine_writes(input int e, input bit rx);
      if (e == 0) begin
        return g_end[0].u_kex.eng_mem_req && g_end[0].u_kex.eng_mem_we &&
            (g_end[0].u_kex.eng_mem_dir == rx) &&
            (rx ? g_end[0].u_kex.rx_eng_gnt : g_end[0].u_kex.tx_eng_gnt);
      end
      return g_end[1].u_kex.eng_mem_req && g_end[1].u_kex.eng_mem_we &&
          (g_end[1].u_kex.eng_mem_dir == rx) &&
          (rx ? g_end[1].u_kex.rx_eng_gnt : g_end[1].u_kex.tx_eng_gnt);
    endfunction

    task wait_engine_write(input int e, input bit rx);
      longint unsigned start_cycle = cycle;
      do @(negedge pclk); while (!engine_writes(e, rx) && cycle - start_cycle < 400000);
      check(engine_writes(e, rx), $sformatf("%s: no engine write-back seen", end_name(e)));
    endtask

    task test_corners();
      kex_msg m;
      logic [31:0] s;
      bit accepted;
      int damaged_before;
      int first;
      longint unsigned start_cycle;
      start(1168);

      // transmit load at end B while its engine decrypts a message from end A
      sw.send_new(0, 256, 0, m);
      start_cycle = cycle;
      do sw.status(1, s); while (!s[KD_KEX_ST_ENGINE_BUSY] && cycle - start_cycle < 400000);
      check(s[KD_KEX_ST_ENGINE_BUSY], "corners: ENGINE_BUSY never set at end B");
      sw.load_keys(1, 40, 39);
      sw.send_new(1, 100, 0, m);
      drain("transmit load during a receive job");
      check_both("transmit load during a receive job");
      check_seq(1, "transmit load during a receive job");

      // A double error written back in a later word of the plaintext is found by the prefetch of
      // that word, not when the slot becomes the read slot.
      reader_on[1] = 0;
      damaged_before = damaged_seen[1];
      sw.send_new(0, 256, 0, m);
      wait_engine_write(1, 1);
      sw.pulse(1, "inj_rx_double");
      damaged_ok[1] = 1;
      reader_on[1] = 1;
      drain("double error in a later word");
      damaged_ok[1] = 0;
      check(damaged_seen[1] == damaged_before + 1, $sformatf(
            "corners: RX_DAMAGED seen %0d times, expected once", damaged_seen[1] - damaged_before));
      count(1, KD_KEX_CNT_ECC_UNCORR);
      check_both("double error in a later word");

      // Every ciphertext byte of this message is escaped. The framer starts after one flag once
      // TX_EN sets, so the escape of the last byte of each row fills a line word and waits there
      // while the next row is read. A double error in any row but the first then meets a 0x7D
      // already sent, which becomes the abort's own.
      sw.set_ctrl(0, 2'b10);
      m = new;
      m.len = 256;
      m.mtype = 8'h31;
      m.stuff_worst = 1;
      sw.send(0, m, accepted);
      wait_engine_write(0, 0);
      sw.pulse(0, "inj_tx_double");
      sw.idle(2 * JOB_BUDGET);
      m.lose_ok = 1;
      m.lost_counter = KD_KEX_CNT_TX_DROP_ECC;
      first = recorded[0].size();
      sw.set_ctrl(0, 2'b11);
      drain("double error behind an escape");
      check(wire_aborts[0] == 1, $sformatf("corners: %0d aborts on the wire, expected 1",
                                           wire_aborts[0]));
      // The header holds no byte to escape, so a frame cut after the escape of a row's last byte
      // is 12 + 8k - 1 bytes long, the 0x7D included.
      check(recorded[0].size() > first && (recorded[0][first].size() - 12) % 8 == 7, $sformatf(
            "corners: the abort came after %0d bytes, not behind an escape",
            (recorded[0].size() > first) ? recorded[0][first].size() : 0));
      count(0, KD_KEX_CNT_ECC_UNCORR);
      sw.send_new(0, 10, 0, m);
      drain("after the abort behind an escape");
      check_both("double error behind an escape");
    endtask

    // TX_SENT of end A, preset two below the top by the caller, stops at 32 bits of ones, and a
    // snapshot with clear restarts it
    task test_saturation();
      logic [31:0] value;
      bit err;
      kex_msg m;
      for (int k = 0; k < 3; k++) sw.send_new(0, 20, 0, m);
      drain("saturation");
      sw.pulse(0, "snap");
      sw.rd(0, KD_KEX_CNT_BASE + 8'(4 * KD_KEX_CNT_TX_SENT), value, err);
      check(!err && value == 32'hFFFF_FFFF, $sformatf("saturation: TX_SENT %08x, expected ffffffff",
                                                      value));
      sw.pulse(0, "snap_clear");
      sw.pulse(0, "snap");
      sw.rd(0, KD_KEX_CNT_BASE + 8'(4 * KD_KEX_CNT_TX_SENT), value, err);
      check(!err && value == 32'h0, $sformatf("saturation: TX_SENT %08x after the clear", value));
    endtask
  endclass

  // The coverage build refuses a force of a counter register from a class method, so the preset
  // is a task of the module.
  task preset_sent_count();
    force g_end[0].u_kex.u_cnt.g_cnt[KD_KEX_CNT_TX_SENT].count_q = 32'hFFFF_FFFE;
    @(posedge pclk);
    #1;
    release g_end[0].u_kex.u_cnt.g_cnt[KD_KEX_CNT_TX_SENT].count_q;
  endtask

  kex_tests tests = new();

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("TEST=%s", test_name));
    trace = $test$plusargs("TRACE");
    for (int e = 0; e < ENDS; e++) begin
      presetn[e] = 1'b0;
      reg_req[e] = 1'b0;
      reg_write[e] = 1'b0;
      reg_addr[e] = '0;
      reg_wdata[e] = '0;
      reg_strb[e] = '0;
      key_ld_tx[e] = 1'b0;
      key_ld_rx[e] = 1'b0;
      key_ld_key[e] = '0;
      key_ld_seq[e] = '0;
      zeroize[e] = 1'b0;
      snap[e] = 1'b0;
      snap_clear[e] = 1'b0;
      inj_tag[e] = 1'b0;
      inj_tx_single[e] = 1'b0;
      inj_tx_double[e] = 1'b0;
      inj_rx_single[e] = 1'b0;
      inj_rx_double[e] = 1'b0;
      line_ready[e] = 1'b0;
      line_tx_underrun[e] = 1'b0;
      line_rx_valid[e] = 1'b0;
      line_rx_word[e] = FLAGS;
      line_rx_gap[e] = 1'b0;
      bus[e] = new(1);
      reader_on[e] = 1;
      last_out[e] = FLAGS;
      corrupt_pos[e] = -1;
      next_tick[e] = 1 << 40;
      model_rx_open(e);
    end
    repeat (3) @(posedge pclk);
    case (test_name)
      "lengths": tests.test_lengths();
      "stream": tests.test_stream();
      "budget": tests.test_budget();
      "replay": tests.test_replay();
      "nofill": tests.test_nofill();
      "rxkey": tests.test_rxkey();
      "zeroize": tests.test_zeroize();
      "seqtop": tests.test_seqtop();
      "ecc": tests.test_ecc();
      "zeroecc": tests.test_zeroecc();
      "lenmis": tests.test_lenmis();
      "drops": tests.test_drops();
      "overrun": tests.test_overrun();
      "refusals": tests.test_refusals();
      "enables": tests.test_enables();
      "reset": tests.test_reset();
      "fillmeet": tests.test_fillmeet();
      "chaos": tests.test_chaos();
      "prefetch": tests.test_prefetch();
      "corners": begin
        tests.test_corners();
        preset_sent_count();
        tests.test_saturation();
      end
      default: fail({"unknown test ", test_name});
    endcase
    $display("test %s: checks %0d errors %0d, delivered %0d and %0d, cycles %0d", test_name, checks,
             errors, delivered[0], delivered[1], cycle);
    if (errors == 0 && checks > 0) $display("KD-PASS tb_kex %s", test_name);
    else $display("KD-FAIL tb_kex %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #30ms;
    fail("timeout");
    $display("KD-FAIL tb_kex %s: timeout", test_name);
    $finish;
  end
