// Key-exchange channel: messages, line monitor and far-end scoreboard of each direction
package kd_tb_kex_pkg;
  import kd_model_pkg::*;

  localparam int CLK_PER_FRAME = 497;

  // The GCC bytes leave in word 306 and the line monitor takes the frame at word 407, about 124
  // clk cycles later. Line times below are moved back by that much.
  localparam int GCC_TO_FRAME_END = 124;

  // A message sent this many frames before the closing flag of the one ahead of it is surely
  // ready by then: its job takes at most 2,000 pclk cycles with the port fully shared, and a
  // frame is 117 cycles at 100 MHz, which leaves room for one more job ahead of it.
  localparam int QUEUED_MARGIN = 20;

  class kd_kex_msg;
    int index = -1;
    int msg_type;
    int len;
    byte unsigned data[];
    longint unsigned seq;
    bit inject = 0;
    logic [255:0] key;
    int unsigned id;
    longint sent_cycle = -1;
    longint start_cycle = -1;
    longint close_cycle = -1;
    longint read_cycle = -1;
    bit crafted = 0;
    bit may_lose = 0;
    bit on_line = 0;
    bit delivered = 0;
    byte unsigned raw[$];

    function string describe();
      return $sformatf("message %0d (sequence number %0h, %0d bytes, type %02x)", index, seq, len,
                       msg_type);
    endfunction
  endclass

  // one direction: A to B is 0 (A's line), B to A is 1
  class kd_kex_dir;
    string name;
    int errors = 0;
    bit enabled = 0;
    bit verbose = 0;

    // the line carries the client's GCC bytes: frames there are logged, not matched
    bit client_bytes = 0;

    int line_rx = -1;
    int far_rx = -1;
    bit far_model = 0;

    // the far end takes the frame with this MFAS as a gap (its GCC bytes uncorrectable)
    int far_gap_mfas = -1;

    kd_kex_msg sent[$];
    int line_next = 0;
    int read_next = 0;
    int line_drops[KD_KEX_EV_KINDS];
    longint far_base[KD_KEX_EV_KINDS];
    int drops_allowed = 0;

    // tag insertions not yet seen: the next tag that differs from the model in bit 0 of its
    // first byte alone is taken as one
    int tag_inject_pending = 0;
    int frames_ok = 0;
    int foreign_frames = 0;
    kd_kex_msg foreign[$];
    longint words = 0;
    longint last_close_at = -1;
    kd_kex_msg last_on_line;
    int delivered_count = 0;
    longint unsigned far_accepted[$];

    // flags between two messages on the wire, each with whether the second had been queued in time
    int gap_flags[$];
    bit gap_queued[$];

    function new(string name);
      this.name = name;
      line_rx = kd_m_kex_rx_new();
      far_rx = kd_m_kex_rx_new();
      foreach (line_drops[i]) line_drops[i] = 0;
      foreach (far_base[i]) far_base[i] = 0;
    endfunction

    // a few messages of each kind, the kind being the text before the first number
    int kind_count[string];

    function void fail(input string msg);
      string kind = msg;
      for (int i = 0; i < msg.len(); i++)
      if (msg[i] >= "0" && msg[i] <= "9") begin
        kind = msg.substr(0, i - 1);
        break;
      end
      errors++;
      if (!kind_count.exists(kind)) kind_count[kind] = 0;
      kind_count[kind]++;
      if (kind_count[kind] <= 4) $error("channel %s: %s", name, msg);
    endfunction

    // the far end's receiver in the model, which sees the line with the test's gaps
    function void far_key(input logic [255:0] key, input int unsigned id,
                          input longint unsigned floor);
      for (int i = 0; i < 32; i++) kd_m_kex_put_key(i, key[255-8*i-:8]);
      kd_m_kex_rx_set_id(far_rx, id);
      kd_m_kex_rx_load_key(far_rx, floor);
      far_model = 1;
    endfunction

    function longint far_count(input int kind);
      return kd_m_kex_rx_count(far_rx, kind);
    endfunction

    function void add(kd_kex_msg m);
      m.index = sent.size();
      if (verbose) $display("channel %s: cycle %0d %s sent", name, m.sent_cycle, m.describe());
      sent.push_back(m);
    endfunction

    function kd_kex_msg by_seq(input longint unsigned seq);
      foreach (sent[i]) if (sent[i].seq == seq && !sent[i].crafted) return sent[i];
      return null;
    endfunction

    // expected ciphertext and tag from the model, through the shared buffers
    function bit seal_matches(kd_kex_msg m, output string why);
      for (int i = 0; i < 32; i++) kd_m_kex_put_key(i, m.key[255-8*i-:8]);
      for (int i = 0; i < m.len; i++) kd_m_kex_put(i, m.data[i]);
      kd_m_kex_seal(m.id, m.seq, m.msg_type, m.len);
      if (kd_m_kex_rx_ev_type(line_rx) != m.msg_type || kd_m_kex_rx_ev_len(line_rx) != m.len) begin
        why = $sformatf("type %02x length %0d on the line", kd_m_kex_rx_ev_type(line_rx),
                        kd_m_kex_rx_ev_len(line_rx));
        return 0;
      end
      for (int i = 0; i < m.len; i++)
      if (kd_m_kex_rx_ev_data(line_rx, i) != kd_m_kex_get(i)) begin
        why = $sformatf("ciphertext byte %0d is %02x, model %02x", i, kd_m_kex_rx_ev_data(
                        line_rx, i), kd_m_kex_get(i));
        return 0;
      end
      if (!m.inject && tag_inject_pending > 0 &&
          kd_m_kex_rx_ev_tag(line_rx, 0) == (kd_m_kex_get_tag(0) ^ 8'h01)) begin
        m.inject = 1;
        tag_inject_pending--;
      end
      for (int i = 0; i < 16; i++) begin
        byte unsigned want = kd_m_kex_get_tag(i) ^ ((i == 0 && m.inject) ? 8'h01 : 8'h00);
        if (kd_m_kex_rx_ev_tag(line_rx, i) != want) begin
          why = $sformatf("tag byte %0d is %02x, model %02x%s", i, kd_m_kex_rx_ev_tag(line_rx, i),
                          want, m.inject ? " (inserted error)" : "");
          return 0;
        end
      end
      return 1;
    endfunction

    function void line_frame(input longint cycle);
      longint unsigned seq = kd_m_kex_rx_ev_seq(line_rx);
      int raw_len = kd_m_kex_rx_ev_raw_len(line_rx);
      longint at = kd_m_kex_rx_ev_at(line_rx);
      longint start_at = at - raw_len + 1;
      kd_kex_msg m;
      string why;

      if (client_bytes) begin
        kd_kex_msg record = new();
        record.seq = seq;
        record.close_cycle = cycle - GCC_TO_FRAME_END;
        for (int i = 0; i < raw_len; i++) record.raw.push_back(kd_m_kex_rx_ev_raw(line_rx, i));
        foreign.push_back(record);
        foreign_frames++;
        return;
      end

      while (line_next < sent.size() && sent[line_next].crafted) line_next++;
      while (line_next < sent.size() && sent[line_next].seq < seq) begin
        if (!sent[line_next].may_lose)
          fail($sformatf("%s never left complete, next on the line is sequence number %0h",
                         sent[line_next].describe(), seq));
        line_next++;
        while (line_next < sent.size() && sent[line_next].crafted) line_next++;
      end
      if (line_next >= sent.size() || sent[line_next].seq != seq) begin
        fail($sformatf("frame with sequence number %0h on the line was never sent, or sent twice",
                       seq));
        return;
      end

      m = sent[line_next];
      line_next++;
      if (verbose)
        $display("channel %s: cycle %0d %s closes on the line", name, cycle, m.describe());
      if (!seal_matches(m, why)) fail($sformatf("%s on the line: %s", m.describe(), why));
      m.on_line = 1;
      m.close_cycle = cycle - GCC_TO_FRAME_END;
      m.start_cycle = m.close_cycle - longint'((raw_len + 2) / 4) * CLK_PER_FRAME;
      m.raw.delete();
      for (int i = 0; i < raw_len; i++) m.raw.push_back(kd_m_kex_rx_ev_raw(line_rx, i));
      frames_ok++;

      // flags from the closing flag of the message before to this one's first byte
      if (last_on_line != null && last_close_at >= 0) begin
        gap_flags.push_back(int'(start_at - last_close_at));
        gap_queued.push_back(m.sent_cycle >= 0 &&
                             m.sent_cycle + QUEUED_MARGIN * CLK_PER_FRAME <= last_on_line.close_cycle);
      end
      last_close_at = at;
      last_on_line  = m;
    endfunction

    function void line_word(input bit [31:0] word, input bit gap, input int mfas,
                            input longint cycle);
      int kind;
      if (!enabled) return;
      words++;
      if (verbose && client_bytes && word != 32'h7E7E7E7E)
        $display("channel %s: cycle %0d word %08h%s", name, cycle, word, gap ? " gap" : "");
      kd_m_kex_rx_word(line_rx, word, gap);
      if (far_model) begin
        if (mfas >= 0 && mfas == far_gap_mfas) begin
          far_gap_mfas = -1;
          kd_m_kex_rx_word(far_rx, 0, 1);
        end else kd_m_kex_rx_word(far_rx, word, gap);
        while ((kind = kd_m_kex_rx_next(far_rx)) >= 0)
        if (kind == KD_KEX_EV_ACCEPTED) far_accepted.push_back(kd_m_kex_rx_ev_seq(far_rx));
      end
      while ((kind = kd_m_kex_rx_next(line_rx)) >= 0) begin
        if (kind == KD_KEX_EV_FRAME) begin
          line_frame(cycle);
        end else begin
          line_drops[kind]++;
          last_close_at = -1;
          if (verbose) begin
            string raw = "";
            for (int i = 0; i < kd_m_kex_rx_ev_raw_len(line_rx) && i < 48; i++)
            raw = {raw, $sformatf("%02x", kd_m_kex_rx_ev_raw(line_rx, i))};
            $display("channel %s: cycle %0d %s drop on the line after %0d bytes: %s", name, cycle,
                     KD_KEX_EV_NAME[kind], kd_m_kex_rx_ev_raw_len(line_rx), raw);
          end
          if (client_bytes) continue;
          if (drops_allowed > 0) begin
            drops_allowed--;
            $display("channel %s: %s drop on the line at cycle %0d, as the test allows", name,
                     KD_KEX_EV_NAME[kind], cycle);
          end else begin
            fail($sformatf("%s drop on the transmitted line at cycle %0d", KD_KEX_EV_NAME[kind],
                           cycle));
          end
        end
      end
    endfunction

    // a message read at the far end: sent, exactly as sent, once and in order
    function void delivered(input int msg_type, input int len, const ref byte unsigned data[],
                            input longint unsigned seq, input longint cycle);
      int found = -1;
      for (int i = read_next; i < sent.size(); i++)
      if (sent[i].seq == seq && !sent[i].delivered) begin
        found = i;
        break;
      end
      if (found < 0) begin
        fail($sformatf(
             "far end delivered sequence number %0h, which was not sent after the last delivery (%0d messages sent, next expected index %0d)",
             seq, sent.size(), read_next));
        return;
      end
      for (int i = read_next; i < found; i++)
      if (!sent[i].may_lose)
        fail($sformatf("%s was passed over, %s delivered after it", sent[i].describe(),
                       sent[found].describe()));
      read_next = found + 1;
      if (verbose)
        $display("channel %s: cycle %0d %s read at the far end", name, cycle,
                 sent[found].describe());
      sent[found].delivered = 1;
      sent[found].read_cycle = cycle;
      delivered_count++;
      if (msg_type != sent[found].msg_type || len != sent[found].len) begin
        fail($sformatf("%s delivered with type %02x and length %0d", sent[found].describe(),
                       msg_type, len));
        return;
      end
      for (int i = 0; i < len; i++)
      if (data[i] != sent[found].data[i]) begin
        fail($sformatf("%s delivered with byte %0d %02x, sent %02x", sent[found].describe(), i,
                       data[i], sent[found].data[i]));
        return;
      end
    endfunction

    // every message sent either delivered or allowed to be lost, and seen on the line
    function void check_all_delivered();
      foreach (sent[i]) begin
        if (!sent[i].delivered && !sent[i].may_lose)
          fail($sformatf("%s was never delivered", sent[i].describe()));
        if (!sent[i].on_line && !sent[i].may_lose && !sent[i].crafted)
          fail($sformatf("%s was never seen whole on the line", sent[i].describe()));
      end
    endfunction

    function int lost_count();
      int n = 0;
      foreach (sent[i]) n += !sent[i].delivered;
      return n;
    endfunction
  endclass

  kd_kex_dir kex_dirs[2];

  function automatic kd_kex_dir get_kex_dir(int dir);
    if (kex_dirs[dir] == null) kex_dirs[dir] = new(dir == 0 ? "A to B" : "B to A");
    return kex_dirs[dir];
  endfunction

  // called by the line monitors with the four GCC bytes of every frame, or a gap when the
  // monitor lost the frame grid
  function automatic void kex_line_word(input int stream, input bit [31:0] word, input bit gap,
                                        input int mfas, input longint cycle);
    if (stream > 1 || kex_dirs[stream] == null) return;
    kex_dirs[stream].line_word(word, gap, mfas, cycle);
  endfunction

endpackage
