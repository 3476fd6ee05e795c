// Key-exchange channel testbench: two channels back to back over a line the bench controls
`timescale 1ns / 1ps
module tb_kex;

`include "kd_kex.vh"

  localparam ENDS = 2;
  localparam CNTS = KD_KEX_CNT_NUM;
  localparam JOB_BUDGET = 1000;
  localparam ZEROIZE_BUDGET = 300;

  localparam [31:0] CMD_RELEASE = 32'h1;
  localparam [31:0] CMD_ZEROIZE = 32'h2;
  localparam [31:0] FLAGS = KD_KEX_IDLE_WORD;

  // one-line names of the counters, for messages
  string cnt_name[CNTS] = '{
      "TX_SENT",
      "RX_ACCEPTED",
      "DROP_FCS",
      "DROP_LEN",
      "DROP_REPLAY",
      "DROP_TAG",
      "DROP_OVERRUN",
      "DROP_ABORT",
      "RX_DROP_ECC",
      "RX_DROP_KEY",
      "TX_DROP_ECC",
      "TX_LOST",
      "UNDERRUN",
      "ECC_CORR",
      "ECC_UNCORR",
      "REFUSED"
  };

  // clock
  logic pclk = 1'b0;
  always #5 pclk = ~pclk;

  longint unsigned cycle = 0;
  always @(posedge pclk) cycle <= cycle + 1;

  // ports of both units, index 0 is end A and 1 is end B
  logic        presetn          [ENDS];
  logic        reg_req          [ENDS];
  logic        reg_write        [ENDS];
  logic [ 7:0] reg_addr         [ENDS];
  logic [31:0] reg_wdata        [ENDS];
  logic [ 3:0] reg_strb         [ENDS];
  wire  [31:0] reg_rdata        [ENDS];
  wire         reg_err          [ENDS];
  logic        key_ld_tx        [ENDS];
  logic        key_ld_rx        [ENDS];
  logic [255:0] key_ld_key      [ENDS];
  logic [63:0] key_ld_seq       [ENDS];
  wire         key_ld_refuse    [ENDS];
  logic        zeroize          [ENDS];
  logic        snap             [ENDS];
  logic        snap_clear       [ENDS];
  logic        inj_tag          [ENDS];
  logic        inj_tx_single    [ENDS];
  logic        inj_tx_double    [ENDS];
  logic        inj_rx_single    [ENDS];
  logic        inj_rx_double    [ENDS];
  wire         irq              [ENDS];
  wire         tx_en            [ENDS];
  wire         rx_en            [ENDS];
  wire  [31:0] line_tx_word     [ENDS];
  wire         line_tx_valid    [ENDS];
  wire         line_tx_take     [ENDS];
  logic        line_ready       [ENDS];
  logic        line_tx_underrun [ENDS];
  logic        line_rx_valid    [ENDS];
  logic [31:0] line_rx_word     [ENDS];
  logic        line_rx_gap      [ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    kd_kex u_kex (
        .pclk            (pclk),
        .presetn         (presetn[e]),
        .reg_req         (reg_req[e]),
        .reg_write       (reg_write[e]),
        .reg_addr        (reg_addr[e]),
        .reg_wdata       (reg_wdata[e]),
        .reg_strb        (reg_strb[e]),
        .reg_rdata       (reg_rdata[e]),
        .reg_err         (reg_err[e]),
        .key_ld_tx       (key_ld_tx[e]),
        .key_ld_rx       (key_ld_rx[e]),
        .key_ld_key      (key_ld_key[e]),
        .key_ld_seq      (key_ld_seq[e]),
        .key_ld_refuse   (key_ld_refuse[e]),
        .zeroize         (zeroize[e]),
        .snap            (snap[e]),
        .snap_clear      (snap_clear[e]),
        .inj_tag         (inj_tag[e]),
        .inj_tx_single   (inj_tx_single[e]),
        .inj_tx_double   (inj_tx_double[e]),
        .inj_rx_single   (inj_rx_single[e]),
        .inj_rx_double   (inj_rx_double[e]),
        .irq             (irq[e]),
        .tx_en           (tx_en[e]),
        .rx_en           (rx_en[e]),
        .line_tx_word    (line_tx_word[e]),
        .line_tx_valid   (line_tx_valid[e]),
        .line_tx_take    (line_tx_take[e]),
        .line_ready      (line_ready[e]),
        .line_tx_underrun(line_tx_underrun[e]),
        .line_rx_valid   (line_rx_valid[e]),
        .line_rx_word    (line_rx_word[e]),
        .line_rx_gap     (line_rx_gap[e])
    );
  end

  // run settings and result
  string test_name = "lengths";
  int unsigned seed = 1;
  int period_x10 = 1168;
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $error("%0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic string end_name(input int e);
    return (e == 0) ? "A" : "B";
  endfunction

`include "kex_model.svh"

  // ---------------------------------------------------------------------------------------------
  // Messages

  class kex_msg;
    int len;
    byte unsigned mtype;
    longint unsigned seq;
    byte unsigned plain[$];
    byte unsigned coded[$];
    longint unsigned sent_at;
    longint unsigned closed_at;
    bit lose_ok;
    bit optional;
    int drop_counter = KD_KEX_CNT_RX_DROP_KEY;
    int lost_counter = KD_KEX_CNT_TX_LOST;
    bit stuff_worst;
    int id;
  endclass

  int msg_ids = 0;

  function automatic void fill_payload(ref byte unsigned plain[$], input int len, input int kind);
    plain.delete();
    for (int k = 0; k < len; k++) begin
      case (kind)
        1, 2: plain.push_back((($urandom % 4) == 0) ? 8'($urandom) : (($urandom % 2) ? 8'h7E : 8'h7D));
        default: plain.push_back(8'($urandom));
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected state of each end, from the specification

  byte unsigned m_tx_key[ENDS][32];
  bit m_tx_key_valid[ENDS];
  int unsigned m_tx_id[ENDS];
  int unsigned m_rx_id[ENDS];
  longint unsigned m_tx_seq[ENDS];
  bit [31:0] m_ctrl[ENDS];
  bit [31:0] m_irq_en[ENDS];

  // counters since the last SNAPSHOT_CLEAR (or reset), and the alarms since the last clear
  longint unsigned exp_cnt[ENDS][CNTS];
  longint unsigned cnt_slack[ENDS][CNTS];
  bit [14:0] alarm_must[ENDS];
  bit [14:0] alarm_may[ENDS];

  // messages sent by an end, in wire order, and the messages its far end must deliver
  kex_msg exp_wire[ENDS][$];
  kex_msg exp_read[ENDS][$];
  int delivered[ENDS];
  int wire_frames[ENDS];
  int wire_aborts[ENDS];

  function automatic void count(input int e, input int index, input int n = 1);
    exp_cnt[e][index] += n;
    case (index)
      KD_KEX_CNT_DROP_FCS: alarm_must[e][KD_KEX_AL_DROP_FCS] = 1'b1;
      KD_KEX_CNT_DROP_LEN: alarm_must[e][KD_KEX_AL_DROP_LEN] = 1'b1;
      KD_KEX_CNT_DROP_REPLAY: alarm_must[e][KD_KEX_AL_DROP_REPLAY] = 1'b1;
      KD_KEX_CNT_DROP_TAG: alarm_must[e][KD_KEX_AL_DROP_TAG] = 1'b1;
      KD_KEX_CNT_DROP_OVERRUN: alarm_must[e][KD_KEX_AL_DROP_OVERRUN] = 1'b1;
      KD_KEX_CNT_DROP_ABORT: alarm_must[e][KD_KEX_AL_DROP_ABORT] = 1'b1;
      KD_KEX_CNT_RX_DROP_ECC, KD_KEX_CNT_TX_DROP_ECC: alarm_must[e][KD_KEX_AL_DROP_ECC] = 1'b1;
      KD_KEX_CNT_RX_DROP_KEY: alarm_must[e][KD_KEX_AL_DROP_KEY] = 1'b1;
      KD_KEX_CNT_UNDERRUN: alarm_must[e][KD_KEX_AL_UNDERRUN] = 1'b1;
      KD_KEX_CNT_ECC_CORR: alarm_must[e][KD_KEX_AL_ECC_SINGLE] = 1'b1;
      KD_KEX_CNT_ECC_UNCORR: alarm_must[e][KD_KEX_AL_ECC_DOUBLE] = 1'b1;
      KD_KEX_CNT_REFUSED: alarm_must[e][KD_KEX_AL_REFUSED] = 1'b1;
      KD_KEX_CNT_TX_LOST: alarm_must[e][KD_KEX_AL_TX_LOST] = 1'b1;
      KD_KEX_CNT_RX_ACCEPTED: alarm_must[e][KD_KEX_AL_RX_MSG] = 1'b1;
      default: ;
    endcase
  endfunction

  // a count the test cannot place exactly: up to n more than expected
  function automatic void allow(input int e, input int index, input int n = 1);
    cnt_slack[e][index] += n;
    case (index)
      KD_KEX_CNT_ECC_CORR: alarm_may[e][KD_KEX_AL_ECC_SINGLE] = 1'b1;
      KD_KEX_CNT_RX_DROP_KEY: alarm_may[e][KD_KEX_AL_DROP_KEY] = 1'b1;
      KD_KEX_CNT_DROP_ABORT: alarm_may[e][KD_KEX_AL_DROP_ABORT] = 1'b1;
      KD_KEX_CNT_DROP_LEN: alarm_may[e][KD_KEX_AL_DROP_LEN] = 1'b1;
      KD_KEX_CNT_DROP_FCS: alarm_may[e][KD_KEX_AL_DROP_FCS] = 1'b1;
      KD_KEX_CNT_UNDERRUN: alarm_may[e][KD_KEX_AL_UNDERRUN] = 1'b1;
      KD_KEX_CNT_TX_LOST: alarm_may[e][KD_KEX_AL_TX_LOST] = 1'b1;
      default: ;
    endcase
  endfunction

  function automatic void model_reset(input int e);
    for (int k = 0; k < 32; k++) m_tx_key[e][k] = 0;
    m_tx_key_valid[e] = 0;
    m_tx_id[e] = 0;
    m_rx_id[e] = 0;
    m_tx_seq[e] = 0;
    m_ctrl[e] = 0;
    m_irq_en[e] = 0;
    for (int k = 0; k < CNTS; k++) begin
      exp_cnt[e][k] = 0;
      cnt_slack[e][k] = 0;
    end
    alarm_must[e] = 0;
    alarm_may[e] = 0;
    exp_wire[e].delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Datapath side of each end: frame timing, the two-word transmit buffer of the crossing, and
  // the line in each direction. Direction d carries what end d sends to end 1-d.

  longint unsigned next_tick[ENDS];
  longint unsigned tick_acc[ENDS];
  bit take_want[ENDS];
  int take_hold[ENDS];
  logic [31:0] xbuf[ENDS][$];
  bit primed[ENDS];
  int underrun_delay[ENDS];
  int underruns[ENDS];
  bit trace;
  int taken_bytes[ENDS];
  byte unsigned taken_last[ENDS];
  longint unsigned close_take[ENDS];
  longint unsigned zeroize_cycle[ENDS];
  bit take_block[ENDS];

  // the client's GCC bytes, which reach the line while the channel's transmit enable is off
  logic [31:0] client_words[ENDS][$];

  // line manipulation, per direction
  bit mute[ENDS];
  logic [31:0] inject_words[ENDS][$];
  bit inject_gaps[ENDS][$];
  int corrupt_pos[ENDS];
  byte unsigned corrupt_mask[ENDS];
  int carry_pos[ENDS];
  int gap_next[ENDS];
  logic [31:0] backlog[ENDS][$];
  bit backlog_gap[ENDS][$];
  logic [31:0] last_out[ENDS];
  int rx_latency = 6;
  longint unsigned rx_due[ENDS][$];
  logic [31:0] rx_word_q[ENDS][$];
  bit rx_gap_q[ENDS][$];
  longint unsigned rx_words[ENDS];

  // recorded frames of each direction as they left the transmitter, stuffed, without flags
  byte unsigned rec_bytes[ENDS][$];
  byte unsigned recorded[ENDS][$][$];

  assign line_tx_take[0] = take_want[0] && line_tx_valid[0];
  assign line_tx_take[1] = take_want[1] && line_tx_valid[1];

  function automatic void schedule_tick(input int d);
    tick_acc[d] += period_x10;
    next_tick[d] = tick_acc[d] / 10 + $urandom % 2;
  endfunction

  // one word of direction d on its way to the far end, after the line's manipulation
  function automatic void line_carry(input int d, input logic [31:0] word);
    logic [31:0] out;
    bit gap = 0;
    // one byte of the next frame of the transmitter, counted from its first byte, is corrupted
    for (int k = 0; k < 4; k++) begin
      if (word[31-8*k-:8] == KD_KEX_FLAG) begin
        carry_pos[d] = 0;
      end else begin
        if (corrupt_pos[d] == carry_pos[d]) begin
          word[31-8*k-:8] ^= corrupt_mask[d];
          corrupt_pos[d] = -1;
        end
        carry_pos[d]++;
      end
    end
    if (mute[d]) word = FLAGS;
    backlog[d].push_back(word);
    backlog_gap[d].push_back(1'b0);
    if (gap_next[d] > 0) begin
      backlog_gap[d][backlog_gap[d].size()-1] = 1'b1;
      gap_next[d]--;
    end
    // catch up after injected words by dropping idle words, never after a lone escape
    while (backlog[d].size() > 1 && backlog[d][0] == FLAGS && !backlog_gap[d][0] &&
           last_out[d][7:0] == KD_KEX_FLAG) begin
      void'(backlog[d].pop_front());
      void'(backlog_gap[d].pop_front());
    end
    if (inject_words[d].size() > 0) begin
      out = inject_words[d].pop_front();
      gap = inject_gaps[d].pop_front();
    end else begin
      out = backlog[d].pop_front();
      gap = backlog_gap[d].pop_front();
    end
    last_out[d] = gap ? FLAGS : out;
    rx_due[d].push_back(cycle + rx_latency);
    rx_word_q[d].push_back(out);
    rx_gap_q[d].push_back(gap);
  endfunction

  // the transmitter's own bytes, before the line: frames for the wire check and the recordings
  int flags_run[ENDS];
  bit in_frame[ENDS];
  bit esc_seen[ENDS];
  longint unsigned frame_flags_before[ENDS];

  function automatic void wire_byte(input int d, input byte unsigned b);
    if (b == KD_KEX_FLAG) begin
      if (in_frame[d]) begin
        if (esc_seen[d]) wire_frame_end(d, 1'b1);
        else wire_frame_end(d, 1'b0);
        in_frame[d] = 0;
        flags_run[d] = 0;
      end else begin
        flags_run[d]++;
      end
      esc_seen[d] = 0;
    end else begin
      if (!in_frame[d]) begin
        in_frame[d] = 1;
        rec_bytes[d].delete();
        frame_flags_before[d] = flags_run[d];
      end
      rec_bytes[d].push_back(b);
      esc_seen[d] = (b == KD_KEX_ESC) && !esc_seen[d];
    end
  endfunction

  always @(posedge pclk) begin
    for (int e = 0; e < ENDS; e++) begin
      line_rx_valid[e] <= 1'b0;
      line_tx_underrun[e] <= 1'b0;

      // a take seen by the unit in the cycle that ends here
      if (line_tx_take[e]) begin
        xbuf[e].push_back(line_tx_word[e]);
        taken_last[e] = line_tx_word[e][7:0];
        for (int k = 0; k < 4; k++) begin
          if (line_tx_word[e][31-8*k-:8] == KD_KEX_FLAG && taken_bytes[e] > 0) close_take[e] = cycle;
          if (line_tx_word[e][31-8*k-:8] == KD_KEX_FLAG) taken_bytes[e] = 0;
          else taken_bytes[e]++;
        end
        primed[e] = 1;
        take_want[e] <= 1'b0;
        take_hold[e] = 3 + $urandom % 3;
      end else if (!line_ready[e] || !tx_en[e]) begin
        // The datapath side sends flags or the client's bytes meanwhile, so an escape that ended
        // the unit's last word does not pair with the first byte it gives afterwards.
        xbuf[e].delete();
        esc_seen[e] = 0;
        primed[e] = 0;
        take_want[e] <= 1'b0;
        take_hold[e] = 2;
      end else if (take_block[e]) begin
        take_want[e] <= 1'b0;
      end else if (take_hold[e] > 0) begin
        take_hold[e]--;
      end else if (xbuf[e].size() < 2) begin
        take_want[e] <= 1'b1;
      end

      if (underrun_delay[e] > 0) begin
        underrun_delay[e]--;
        if (underrun_delay[e] == 0) line_tx_underrun[e] <= 1'b1;
      end

      // frame of direction e: the word at column 306 leaves end e
      if (cycle >= next_tick[e]) begin
        automatic logic [31:0] word;
        automatic bit inserted = line_ready[e] && tx_en[e];
        schedule_tick(e);
        if (!line_ready[e]) begin
          word = FLAGS;
        end else if (inserted) begin
          // only the unit's own words go to the wire check, not the flags of an empty buffer
          if (xbuf[e].size() > 0) begin
            word = xbuf[e].pop_front();
            for (int k = 0; k < 4; k++) wire_byte(e, word[31-8*k-:8]);
          end else begin
            word = FLAGS;
            if (primed[e]) begin
              underruns[e]++;
              underrun_delay[e] = 3;
            end
          end
        end else begin
          word = (client_words[e].size() > 0) ? client_words[e].pop_front() : FLAGS;
        end
        line_carry(e, word);
      end

      // direction 1-e arrives at end e
      if (rx_due[1-e].size() > 0 && cycle >= rx_due[1-e][0]) begin
        automatic logic [31:0] word = rx_word_q[1-e].pop_front();
        automatic bit gap = rx_gap_q[1-e].pop_front();
        void'(rx_due[1-e].pop_front());
        if (trace) $display("%0d: to %s %08x%s", cycle, end_name(e), word, gap ? " gap" : "");
        if (line_ready[e]) begin
          line_rx_valid[e] <= 1'b1;
          line_rx_word[e]  <= word;
          line_rx_gap[e]   <= gap;
          rx_words[e]++;
          expect_rx_word(e, word, gap);
        end else begin
          expect_rx_word(e, FLAGS, 1'b1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Wire check: every frame an end sends is the model's frame of the next message it accepted

  int flag_checks = 0;
  longint unsigned last_close[ENDS];

  function automatic bit is_prefix(ref byte unsigned part[$], ref byte unsigned whole[$], input int n);
    if (n > whole.size()) return 0;
    for (int k = 0; k < n; k++) if (part[k] != whole[k]) return 0;
    return 1;
  endfunction

  function automatic void wire_frame_end(input int d, input bit aborted);
    byte unsigned copy[$];
    copy = rec_bytes[d];
    recorded[d].push_back(copy);
    if (aborted) begin
      int n = copy.size() - 1;
      if (n == 0) return;
      wire_aborts[d]++;
      while (exp_wire[d].size() > 0) begin
        kex_msg m = exp_wire[d][0];
        if (m.lose_ok && is_prefix(copy, m.coded, n)) begin
          void'(exp_wire[d].pop_front());
          count(d, m.lost_counter);
          alarm_must[d][KD_KEX_AL_TX_FREED] = 1'b1;
          return;
        end
        if (!m.lose_ok) break;
        void'(exp_wire[d].pop_front());
      end
      fail($sformatf("%s sent an abort after %0d bytes where no loss was allowed", end_name(d), n));
      return;
    end
    while (exp_wire[d].size() > 0) begin
      kex_msg m = exp_wire[d][0];
      if (copy.size() == m.coded.size() && is_prefix(copy, m.coded, copy.size())) begin
        void'(exp_wire[d].pop_front());
        wire_frames[d]++;
        count(d, KD_KEX_CNT_TX_SENT);
        alarm_must[d][KD_KEX_AL_TX_FREED] = 1'b1;
        checks++;
        // a message sent well before the previous one closed follows it after one flag
        if (last_close[d] != 0 && m.sent_at + 3 * JOB_BUDGET < last_close[d]) begin
          flag_checks++;
          check(frame_flags_before[d] == 0, $sformatf(
                "%s: %0d idle flags before message seq %0d, which was ready when the one before closed",
                end_name(d), frame_flags_before[d] + 1, m.seq));
        end
        last_close[d] = cycle;
        m.closed_at = cycle;
        return;
      end
      if (!m.lose_ok) break;
      void'(exp_wire[d].pop_front());
    end
    if (exp_wire[d].size() == 0) begin
      fail($sformatf("%s sent a frame of %0d bytes with no message queued", end_name(d), copy.size()));
    end else begin
      kex_msg m = exp_wire[d][0];
      int first = 0;
      while (first < copy.size() && first < m.coded.size() && copy[first] == m.coded[first]) first++;
      fail($sformatf(
           "%s sent a frame of %0d bytes for seq %0d, model %0d bytes, first difference at byte %0d (%02x, model %02x)",
           end_name(d), copy.size(), m.seq, m.coded.size(), first,
           (first < copy.size()) ? copy[first] : 0, (first < m.coded.size()) ? m.coded[first] : 0));
      void'(exp_wire[d].pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Receive expectation: the model's receiver takes every word that reaches an end and gives each
  // frame's fate, with the floor, the key and the four slots of that end

  int rx_open[ENDS];
  bit rx_key_drop_frame[ENDS];
  int rx_unreleased[ENDS];
  longint unsigned rx_close_cycle[ENDS];
  int rx_frame_bytes[ENDS];
  bit rx_escape[ENDS];

  int rx_events[ENDS][kd_model_pkg::KD_KEX_EV_KINDS];

  function automatic void expect_event(input int r, input int kind);
    int h = rx_model[1-r];
    kex_msg m;
    if (kind >= 0 && kind < kd_model_pkg::KD_KEX_EV_KINDS) rx_events[r][kind]++;
    if (rx_key_drop_frame[r]) begin
      rx_key_drop_frame[r] = 0;
      if (kind == kd_model_pkg::KD_KEX_EV_ACCEPTED) kd_model_pkg::kd_m_kex_rx_release(h);
      count(r, KD_KEX_CNT_RX_DROP_KEY);
      return;
    end
    case (kind)
      kd_model_pkg::KD_KEX_EV_ACCEPTED: begin
        m = new;
        m.len = kd_model_pkg::kd_m_kex_rx_ev_len(h);
        m.mtype = 8'(kd_model_pkg::kd_m_kex_rx_ev_type(h));
        m.seq = kd_model_pkg::kd_m_kex_rx_ev_seq(h);
        for (int k = 0; k < m.len; k++) m.plain.push_back(kd_model_pkg::kd_m_kex_rx_ev_data(h, k));
        m.id = msg_ids++;
        m.closed_at = cycle;
        exp_read[r].push_back(m);
        rx_unreleased[r]++;
        rx_close_cycle[r] = cycle;
      end
      kd_model_pkg::KD_KEX_EV_FRAME, kd_model_pkg::KD_KEX_EV_KEY: count(r, KD_KEX_CNT_RX_DROP_KEY);
      kd_model_pkg::KD_KEX_EV_FCS: count(r, KD_KEX_CNT_DROP_FCS);
      kd_model_pkg::KD_KEX_EV_LEN: count(r, KD_KEX_CNT_DROP_LEN);
      kd_model_pkg::KD_KEX_EV_REPLAY: count(r, KD_KEX_CNT_DROP_REPLAY);
      kd_model_pkg::KD_KEX_EV_TAG: count(r, KD_KEX_CNT_DROP_TAG);
      kd_model_pkg::KD_KEX_EV_OVERRUN: count(r, KD_KEX_CNT_DROP_OVERRUN);
      kd_model_pkg::KD_KEX_EV_ABORT: count(r, KD_KEX_CNT_DROP_ABORT);
      default: fail($sformatf("model event %0d unknown", kind));
    endcase
  endfunction

  // a word reaching end r, or a gap; with RX_EN clear the deframer takes nothing
  function automatic void expect_rx_word(input int r, input logic [31:0] word, input bit gap);
    int h = rx_model[1-r];
    int kind;
    if (!rx_en[r]) gap = 1;
    kd_model_pkg::kd_m_kex_rx_word(h, word, int'(gap));
    for (int k = 0; k < 4; k++) begin
      byte unsigned b = word[31-8*k-:8];
      if (gap || b == KD_KEX_FLAG) begin
        rx_frame_bytes[r] = 0;
      end else if (b == KD_KEX_ESC && !rx_escape[r]) begin
        rx_escape[r] = 1;
      end else begin
        rx_escape[r] = 0;
        rx_frame_bytes[r]++;
      end
    end
    forever begin
      kind = kd_model_pkg::kd_m_kex_rx_next(h);
      if (kind < 0) break;
      expect_event(r, kind);
    end
    rx_open[r] = kd_model_pkg::kd_m_kex_rx_in_frame(h);
  endfunction

  // a zeroize or key load at end r drops the frame in its deframer
  function automatic void expect_deframer_drop(input int r);
    if (rx_open[r]) rx_key_drop_frame[r] = 1;
  endfunction

  // zeroize at end e: keys, sequence number and floor cleared, every slot freed
  function automatic void model_zeroize(input int e);
    int h = rx_model[1-e];
    for (int k = 0; k < 32; k++) m_tx_key[e][k] = 0;
    m_tx_key_valid[e] = 0;
    m_tx_seq[e] = 0;
    if (rx_open[e]) begin
      rx_key_drop_frame[e] = 1;
      kd_model_pkg::kd_m_kex_rx_word(h, FLAGS, 1);
      forever begin
        int kind = kd_model_pkg::kd_m_kex_rx_next(h);
        if (kind < 0) break;
        expect_event(e, kind);
      end
      rx_open[e] = 0;
    end
    kd_model_pkg::kd_m_kex_rx_zeroize(h);
    kd_model_pkg::kd_m_kex_rx_set_slots(h, KD_KEX_SLOTS_N);
    rx_unreleased[e] = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register access and software, one semaphore per end so that background readers and writers
  // keep one access every other cycle between them

  semaphore bus[ENDS];
  bit damaged_ok[ENDS];
  int damaged_seen[ENDS];

  class kex_sw;

    task access(input int e, input bit write, input logic [7:0] addr, input logic [31:0] wdata,
                input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      bus[e].get(1);
      @(posedge pclk);
      #1;
      reg_req[e] = 1'b1;
      reg_write[e] = write;
      reg_addr[e] = addr;
      reg_wdata[e] = wdata;
      reg_strb[e] = strb;
      @(negedge pclk);
      rdata = reg_rdata[e];
      err = reg_err[e];
      @(posedge pclk);
      #1;
      reg_req[e] = 1'b0;
      reg_write[e] = 1'b0;
      reg_addr[e] = 8'hFC;
      reg_wdata[e] = 32'hDEAD_BEEF;
      bus[e].put(1);
    endtask

    task wr(input int e, input logic [7:0] addr, input logic [31:0] data, input bit exp_err = 0);
      logic [31:0] rdata;
      bit err;
      access(e, 1'b1, addr, data, 4'hF, rdata, err);
      check(err == exp_err, $sformatf("%s write %02x = %08x: pslverr %0d, expected %0d",
                                      end_name(e), addr, data, err, exp_err));
    endtask

    task rd(input int e, input logic [7:0] addr, output logic [31:0] data, output bit err);
      access(e, 1'b0, addr, 32'h0, 4'h0, data, err);
    endtask

    task rd_check(input int e, input logic [7:0] addr, input logic [31:0] exp,
                  input string what = "", input bit exp_err = 0);
      logic [31:0] data;
      bit err;
      rd(e, addr, data, err);
      check(err == exp_err && data == exp, $sformatf(
            "%s read %02x%s = %08x err %0d, expected %08x err %0d", end_name(e), addr,
            (what == "") ? "" : {" (", what, ")"}, data, err, exp, exp_err));
    endtask

    task status(input int e, output logic [31:0] data);
      bit err;
      rd(e, KD_KEX_STATUS, data, err);
      check(!err, $sformatf("%s: STATUS read refused", end_name(e)));
    endtask

    task idle(input int n);
      repeat (n) @(posedge pclk);
    endtask

    // pulses of kd_mgt, each in a cycle of its own
    task pulse(input int e, input string which);
      bus[e].get(1);
      @(posedge pclk);
      #1;
      case (which)
        "zeroize": begin
          zeroize[e] = 1'b1;
          zeroize_cycle[e] = cycle;
        end
        "snap": snap[e] = 1'b1;
        "snap_clear": snap_clear[e] = 1'b1;
        "inj_tag": inj_tag[e] = 1'b1;
        "inj_tx_single": inj_tx_single[e] = 1'b1;
        "inj_tx_double": inj_tx_double[e] = 1'b1;
        "inj_rx_single": inj_rx_single[e] = 1'b1;
        "inj_rx_double": inj_rx_double[e] = 1'b1;
        default: fail({"unknown pulse ", which});
      endcase
      @(posedge pclk);
      #1;
      zeroize[e] = 1'b0;
      snap[e] = 1'b0;
      snap_clear[e] = 1'b0;
      inj_tag[e] = 1'b0;
      inj_tx_single[e] = 1'b0;
      inj_tx_double[e] = 1'b0;
      inj_rx_single[e] = 1'b0;
      inj_rx_double[e] = 1'b0;
      bus[e].put(1);
    endtask

    // channel key load through CMD: a transmit load is refused while key_ld_refuse is high
    task key_load(input int e, input bit rx, input byte unsigned key[32], input longint unsigned seq,
                  output bit refused);
      logic [255:0] flat;
      for (int k = 0; k < 32; k++) flat[255-8*k-:8] = key[k];
      bus[e].get(1);
      @(posedge pclk);
      #1;
      key_ld_key[e] = flat;
      key_ld_seq[e] = seq;
      refused = 0;
      if (rx) begin
        key_ld_rx[e] = 1'b1;
      end else if (key_ld_refuse[e]) begin
        refused = 1;
      end else begin
        key_ld_tx[e] = 1'b1;
      end
      @(posedge pclk);
      #1;
      key_ld_tx[e] = 1'b0;
      key_ld_rx[e] = 1'b0;
      key_ld_key[e] = '0;
      key_ld_seq[e] = '0;
      bus[e].put(1);
      if (!refused) begin
        if (rx) begin
          // the frame in the deframer is dropped, and so are the jobs still queued, which the
          // bench cannot tell from a job already done: those recent ones may go either way
          expect_deframer_drop(e);
          for (int k = 0; k < exp_read[e].size(); k++) begin
            if (exp_read[e][k].closed_at + 5 * JOB_BUDGET > cycle) exp_read[e][k].optional = 1;
          end
          model_rx_key(1 - e, key, seq);
        end else begin
          m_tx_key[e] = key;
          m_tx_seq[e] = seq;
          m_tx_key_valid[e] = 1;
        end
      end
    endtask

    task wait_status_clear(input int e, input logic [31:0] mask, input int limit, input string what,
                           output int waited);
      logic [31:0] s;
      longint unsigned start = cycle;
      do status(e, s); while ((s & mask) != 0 && cycle - start < limit);
      waited = int'(cycle - start);
      check((s & mask) == 0, $sformatf("%s: %s still set after %0d cycles (STATUS %08x)",
                                       end_name(e), what, limit, s));
    endtask

    task load_keys(input int e, input longint unsigned tx_seq, input longint unsigned floor);
      byte unsigned key[32];
      bit refused;
      int waited;
      for (int k = 0; k < 32; k++) key[k] = 8'($urandom);
      key_load(e, 0, key, tx_seq, refused);
      check(!refused, $sformatf("%s: transmit key load refused", end_name(e)));
      key_load(1 - e, 1, key, floor, refused);
      wait_status_clear(e, 32'h1 << KD_KEX_ST_TX_KEY_BUSY, 2 * JOB_BUDGET, "TX_KEY_BUSY", waited);
      wait_status_clear(1 - e, 32'h1 << KD_KEX_ST_RX_KEY_BUSY, 3 * JOB_BUDGET, "RX_KEY_BUSY",
                        waited);
    endtask

    // both directions up: identifiers, keys, enables
    task bring_up(input longint unsigned seq0 = 1);
      for (int e = 0; e < ENDS; e++) begin
        m_tx_id[e] = $urandom;
        m_rx_id[1-e] = m_tx_id[e];
      end
      for (int e = 0; e < ENDS; e++) set_ids(e, m_tx_id[e], m_rx_id[e]);
      for (int e = 0; e < ENDS; e++) load_keys(e, seq0, seq0 - 1);
      for (int e = 0; e < ENDS; e++) set_ctrl(e, 2'b11);
    endtask

    task set_ids(input int e, input int unsigned tx_id, input int unsigned rx_id);
      wr(e, KD_KEX_TX_ID, tx_id);
      wr(e, KD_KEX_RX_ID, rx_id);
      m_tx_id[e] = tx_id;
      m_rx_id[e] = rx_id;
      kd_model_pkg::kd_m_kex_rx_set_id(rx_model[1-e], rx_id);
    endtask

    task set_ctrl(input int e, input bit [1:0] value);
      wr(e, KD_KEX_CTRL, {30'd0, value});
      m_ctrl[e] = {30'd0, value};
    endtask

    // fill and send one message, with the expected outcome of the specification
    task send(input int e, input kex_msg m, output bit accepted);
      logic [31:0] s;
      bit err;
      logic [31:0] rdata;
      int words = (m.len + 3) / 4;
      m.seq = m_tx_seq[e];
      if (m.stuff_worst) model_stuffing_plain(m_tx_key[e], m_tx_id[e], m.mtype, m.seq, m.len, m.plain);
      for (int w = 0; w < words; w++) begin
        logic [31:0] data = 0;
        for (int k = 0; k < 4; k++) data[31-8*k-:8] = (4 * w + k < m.len) ? m.plain[4*w+k] : 8'($urandom);
        access(e, 1'b1, KD_KEX_TX_DATA, data, 4'hF, rdata, err);
        if (err) begin
          count(e, KD_KEX_CNT_REFUSED);
          fail($sformatf("%s: data port write %0d of a %0d-byte message refused", end_name(e), w,
                         m.len));
        end
      end
      m.id = msg_ids++;
      m.sent_at = cycle;
      model_frame(m_tx_key[e], m_tx_id[e], m.mtype, m.seq, m.plain, 0, m.coded);
      access(e, 1'b1, KD_KEX_SEND, {8'd0, m.mtype, 7'd0, 9'(m.len)}, 4'hF, rdata, err);
      accepted = !err;
      if (err) begin
        count(e, KD_KEX_CNT_REFUSED);
        fail($sformatf("%s: send of %0d bytes refused", end_name(e), m.len));
      end else begin
        m_tx_seq[e]++;
        exp_wire[e].push_back(m);
      end
    endtask

    task send_new(input int e, input int len, input int kind, output kex_msg m);
      bit accepted;
      m = new;
      m.len = len;
      m.mtype = 8'($urandom);
      fill_payload(m.plain, len, kind);
      m.stuff_worst = (kind == 1);
      send(e, m, accepted);
    endtask

    // wait for a fill slot, then send
    task send_when_free(input int e, input int len, input int kind, input int limit = 200000);
      logic [31:0] s;
      kex_msg m;
      longint unsigned start = cycle;
      do status(e, s); while (!s[KD_KEX_ST_FILL] && cycle - start < limit);
      check(s[KD_KEX_ST_FILL], $sformatf("%s: no fill slot for %0d cycles", end_name(e), limit));
      send_new(e, len, kind, m);
    endtask

    // a refused access: pslverr, no effect, counted where the specification says so
    task refused_write(input int e, input logic [7:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, input bit counted, input string what);
      logic [31:0] rdata;
      bit err;
      access(e, 1'b1, addr, data, strb, rdata, err);
      check(err, $sformatf("%s: %s not refused", end_name(e), what));
      if (counted) count(e, KD_KEX_CNT_REFUSED);
    endtask

    // read the message in the read slot and release it
    task read_message(input int r, output bit got);
      logic [31:0] info, seq_lo, seq_hi, data, s;
      bit err;
      kex_msg m = new;
      int len;
      status(r, s);
      got = s[KD_KEX_ST_RX_READY];
      if (!got) return;
      rd(r, KD_KEX_RX_INFO, info, err);
      rd(r, KD_KEX_RX_SEQ_LO, seq_lo, err);
      rd(r, KD_KEX_RX_SEQ_HI, seq_hi, err);
      len = info[8:0];
      m.len = len;
      m.mtype = info[23:16];
      m.seq = {seq_hi, seq_lo};
      check(info[31], $sformatf("%s: RX_INFO not valid with RX_READY set", end_name(r)));
      for (int w = 0; w < (len + 3) / 4; w++) begin
        rd(r, KD_KEX_RX_DATA, data, err);
        check(!err, $sformatf("%s: RX_DATA word %0d refused", end_name(r), w));
        for (int k = 0; k < 4 && 4 * w + k < len; k++) m.plain.push_back(data[31-8*k-:8]);
      end
      rd_check(r, KD_KEX_RX_DATA, 32'h0, "past the message");
      status(r, s);
      check(!s[KD_KEX_ST_RX_DAMAGED] || damaged_ok[r], $sformatf(
            "%s: RX_DAMAGED after reading seq %0d", end_name(r), m.seq));
      if (s[KD_KEX_ST_RX_DAMAGED]) damaged_seen[r]++;
      wr(r, KD_KEX_CMD, CMD_RELEASE);
      kd_model_pkg::kd_m_kex_rx_release(rx_model[1-r]);
      rx_unreleased[r]--;
      compare_delivered(r, m, s[KD_KEX_ST_RX_DAMAGED]);
    endtask

  endclass

  kex_sw sw = new();

  function automatic void compare_delivered(input int r, input kex_msg m, input bit damaged);
    while (exp_read[r].size() > 0) begin
      kex_msg x = exp_read[r][0];
      bit same = (x.len == m.len) && (x.mtype == m.mtype) && (x.seq == m.seq);
      if (same && !damaged) begin
        for (int k = 0; k < m.len; k++) if (x.plain[k] != m.plain[k]) same = 0;
      end
      if (same) begin
        void'(exp_read[r].pop_front());
        delivered[r]++;
        count(r, KD_KEX_CNT_RX_ACCEPTED);
        checks++;
        return;
      end
      if (!x.optional) begin
        int first = 0;
        while (first < m.len && first < x.len && x.plain[first] == m.plain[first]) first++;
        fail($sformatf(
             "%s delivered seq %0d type %02x len %0d, expected seq %0d type %02x len %0d (first payload difference at %0d)",
             end_name(r), m.seq, m.mtype, m.len, x.seq, x.mtype, x.len, first));
        void'(exp_read[r].pop_front());
        return;
      end
      resolve_dropped(r);
    end
    fail($sformatf("%s delivered seq %0d len %0d that the model never accepted", end_name(r),
                   m.seq, m.len));
  endfunction

  // an optional message the unit dropped: counted by its cause, its slot free again
  int resolved_dropped = 0;

  function automatic void resolve_dropped(input int r);
    kex_msg x = exp_read[r].pop_front();
    resolved_dropped++;
    count(r, x.drop_counter);
    kd_model_pkg::kd_m_kex_rx_release(rx_model[1-r]);
    rx_unreleased[r]--;
  endfunction

  // background readers, one per end
  bit reader_on[ENDS];

  initial begin
    bit got;
    wait (presetn[0] === 1'b1);
    forever begin
      @(posedge pclk);
      if (reader_on[0] && presetn[0]) begin
        sw.read_message(0, got);
        if (!got) sw.idle(6);
      end
    end
  end

  initial begin
    bit got;
    wait (presetn[1] === 1'b1);
    forever begin
      @(posedge pclk);
      if (reader_on[1] && presetn[1]) begin
        sw.read_message(1, got);
        if (!got) sw.idle(6);
      end
    end
  end

`include "kex_tests.svh"

endmodule
