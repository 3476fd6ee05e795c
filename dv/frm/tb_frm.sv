// Framing and scrambling testbench
`timescale 1ns / 1ps
module tb_frm;
  import kd_model_pkg::*;

  localparam WORDS = 408;
  localparam FRAME_BYTES = 16320;
  localparam ROW_WORDS = 102;
  localparam TXG_CYCLES = 3;
  localparam SCR_CYCLES = 1;
  localparam RX_CYCLES = 3;

  // sideband fields
  localparam SB_SOF = 0;
  localparam SB_WIDX = 1;
  localparam SB_MFAS = 10;
  localparam SB_FNUM = 18;
  localparam SB_INF = 26;
  localparam SB_INM = 27;
  localparam SB_LALIGN = 28;
  localparam SB_BREAK = 29;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  always #1.176 clk = ~clk;

  reg [15:0] cfg_lof_set = 16'd3;
  reg [15:0] cfg_lof_clr = 16'd4;
  reg [15:0] cfg_lom_set = 16'd2;
  reg [15:0] cfg_lom_clr = 16'd3;

  reg txg_in_valid = 1'b0;
  reg txg_in_sof = 1'b0;
  reg [319:0] txg_in_data = '0;
  wire txg_out_valid;
  wire [319:0] txg_out_data;
  wire [69:0] txg_out_sb;
  reg scr_in_valid = 1'b0;
  reg [319:0] scr_in_data = '0;
  reg [69:0] scr_in_sb = '0;
  wire scr_out_valid;
  wire [319:0] scr_out_data;
  wire [69:0] scr_out_sb;
  reg rx_in_valid = 1'b0;
  reg [319:0] rx_in_data = '0;
  reg [69:0] rx_in_sb = '0;
  wire rx_out_valid;
  wire [319:0] rx_out_data;
  wire [69:0] rx_out_sb;
  wire oof, lof, oom, lom;
  wire ev_sof_err, ev_mfas_err, ev_fas_err;

  kd_frm dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_lof_set  (cfg_lof_set),
      .cfg_lof_clr  (cfg_lof_clr),
      .cfg_lom_set  (cfg_lom_set),
      .cfg_lom_clr  (cfg_lom_clr),
      .txg_in_valid (txg_in_valid),
      .txg_in_sof   (txg_in_sof),
      .txg_in_data  (txg_in_data),
      .txg_out_valid(txg_out_valid),
      .txg_out_data (txg_out_data),
      .txg_out_sb   (txg_out_sb),
      .scr_in_valid (scr_in_valid),
      .scr_in_data  (scr_in_data),
      .scr_in_sb    (scr_in_sb),
      .scr_out_valid(scr_out_valid),
      .scr_out_data (scr_out_data),
      .scr_out_sb   (scr_out_sb),
      .rx_in_valid  (rx_in_valid),
      .rx_in_data   (rx_in_data),
      .rx_in_sb     (rx_in_sb),
      .rx_out_valid (rx_out_valid),
      .rx_out_data  (rx_out_data),
      .rx_out_sb    (rx_out_sb),
      .oof          (oof),
      .lof          (lof),
      .oom          (oom),
      .lom          (lom),
      .ev_sof_err   (ev_sof_err),
      .ev_mfas_err  (ev_mfas_err),
      .ev_fas_err   (ev_fas_err)
  );

  int errors = 0;
  int checks = 0;
  int unsigned run_seed;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("%s", msg);
  endtask

  function automatic byte unsigned rnd_byte(int unsigned a, int unsigned b);
    int unsigned x;
    x = run_seed ^ (a * 32'h9E3779B1) ^ (b * 32'h85EBCA77);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    x = x ^ (x >> 15);
    return x[7:0];
  endfunction

  function automatic logic [319:0] word_of(const ref byte unsigned fr[], input int unsigned w);
    logic [319:0] d;
    for (int i = 0; i < 40; i++) d[319-8*i-:8] = fr[40*w+i];
    return d;
  endfunction

  function automatic logic [69:0] grid_sb(int unsigned w);
    logic [69:0] sb;
    sb = '0;
    sb[SB_SOF] = (w == 0);
    sb[SB_WIDX+:9] = w[8:0];
    return sb;
  endfunction

  // valid every cycle at 100, random below
  int unsigned valid_pct = 100;
  function automatic bit take_valid();
    return valid_pct >= 100 || $urandom_range(99) < valid_pct;
  endfunction

  // the inputs keep toggling through reset, and nothing may come out
  task automatic do_reset();
    #0.3 rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      txg_in_valid <= $urandom_range(1);
      txg_in_sof <= $urandom_range(1);
      txg_in_data <= {10{$urandom}};
      scr_in_valid <= $urandom_range(1);
      scr_in_sb <= {3{$urandom}};
      rx_in_valid <= $urandom_range(1);
      rx_in_sb <= {3{$urandom}};
    end
    @(posedge clk);
    txg_in_valid <= 1'b0;
    txg_in_sof   <= 1'b0;
    scr_in_valid <= 1'b0;
    rx_in_valid  <= 1'b0;
    @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n && (txg_out_valid || scr_out_valid || rx_out_valid || ev_sof_err || ev_mfas_err ||
                   ev_fas_err))
      fail("valid or event out during reset");
  end

  // ------------------------------------------------------------------
  // scrambler against the model's kd_m_scramble

  typedef struct {
    logic [319:0] data;
    logic [69:0]  sb;
    longint       stamp;
  } item_t;

  item_t scr_exp[$];
  int scr_seen;

  task automatic run_scr(int unsigned frames, int unsigned pct);
    byte unsigned fr[];
    byte unsigned sc[];
    item_t it;
    do_reset();
    valid_pct = pct;
    scr_seen = 0;
    fr = new[FRAME_BYTES];
    for (int f = 0; f < frames; f++) begin
      for (int b = 0; b < FRAME_BYTES; b++) fr[b] = rnd_byte(f, b);
      sc = fr;
      kd_m_scramble(sc);
      for (int w = 0; w < WORDS; w++) begin
        while (!take_valid()) begin
          scr_in_valid <= 1'b0;
          @(posedge clk);
        end
        scr_in_valid <= 1'b1;
        scr_in_data <= word_of(fr, w);
        scr_in_sb <= grid_sb(w) | (70'(f) << SB_FNUM);
        it.data = word_of(sc, w);
        it.sb = grid_sb(w) | (70'(f) << SB_FNUM);
        it.stamp = cycle + SCR_CYCLES + 1;
        scr_exp.push_back(it);
        @(posedge clk);
      end
    end
    scr_in_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (scr_exp.size() != 0) fail($sformatf("scrambler: %0d words never came out", scr_exp.size()));
    $display("scrambler at %0d%% valid: %0d words against the model", pct, scr_seen);
  endtask

  always @(posedge clk) begin
    if (scr_out_valid) begin
      item_t it;
      if (scr_exp.size() == 0) fail("scrambler: word out with none expected");
      else begin
        it = scr_exp.pop_front();
        checks++;
        scr_seen++;
        if (scr_out_data !== it.data || scr_out_sb !== it.sb)
          fail($sformatf("scrambler word %0d: got %h want %h", scr_seen - 1, scr_out_data, it.data
               ));
        if (cycle != it.stamp)
          fail($sformatf(
               "scrambler word %0d out at cycle %0d, want %0d", scr_seen - 1, cycle, it.stamp));
      end
    end
  end

  // ------------------------------------------------------------------
  // transmit generator against a word-level model of the grid rules

  typedef struct {
    logic [319:0] data;
    bit           sof;
  } client_t;

  typedef struct {
    logic [319:0] data;
    logic [69:0]  sb;
    bit           sof_err;
    bit           mfas_err;
    longint       stamp;
  } txg_item_t;

  client_t   txg_stream    [$];
  txg_item_t txg_exp       [$];
  int        txg_seen;
  int        txg_sof_errs;
  int        txg_mfas_errs;
  int        txg_move_word;
  bit        txg_move_seen;

  // one client frame, sof on its first word unless dropped
  task automatic client_frame(int id, int len, int mfas, bit sof = 1'b1);
    client_t c;
    for (int w = 0; w < len; w++) begin
      for (int i = 0; i < 40; i++) c.data[319-8*i-:8] = rnd_byte(1000 + id, 40 * w + i);
      if (w == 0) c.data[319-48-:8] = mfas[7:0];
      c.sof = sof && (w == 0);
      txg_stream.push_back(c);
    end
  endtask

  // expected line word for grid position w
  function automatic logic [319:0] txg_shape(logic [319:0] d, int unsigned w, bit brk);
    int unsigned row, col;
    logic [7:0] b;
    row = w / ROW_WORDS + 1;
    for (int i = 0; i < 40; i++) begin
      col = 40 * (w % ROW_WORDS) + i + 1;
      b   = d[319-8*i-:8];
      if (row == 1 && col <= 6) b = (col <= 3) ? 8'hF6 : 8'h28;
      else if (row == 1 && col == 7) b = b;
      else if (row == 1 && col <= 14) b = 8'h00;
      else if ((row == 2 && col <= 2) || (row == 3 && (col == 13 || col == 14)) ||
               (row == 4 && col >= 9 && col <= 14))
        b = 8'h00;
      else if (col >= 3825) b = 8'h00;
      else if (brk) b = 8'hFF;
      d[319-8*i-:8] = b;
    end
    return d;
  endfunction

  task automatic txg_model();
    bit aligned = 0;
    int pos = 0;
    bit cand_valid = 0;
    int cand_pos = 0;
    int cand_count = 0;
    bit seen = 0;
    logic [7:0] prev = 0;
    logic [7:0] mfas = 0;
    bit brk = 1;
    txg_item_t it;
    txg_sof_errs  = 0;
    txg_mfas_errs = 0;
    foreach (txg_stream[n]) begin
      bit restart = 0;
      bit sof_err = 0;
      bit mfas_err = 0;
      int w;
      client_t c;
      c = txg_stream[n];
      if (c.sof && !aligned) begin
        restart = 1;
        aligned = 1;
        cand_valid = 0;
      end else if (c.sof && pos != 0) begin
        sof_err = 1;
        if (cand_valid && cand_pos == pos) cand_count++;
        else begin
          cand_valid = 1;
          cand_pos   = pos;
          cand_count = 1;
        end
        if (cand_count == 3) begin
          restart = 1;
          cand_valid = 0;
        end
      end else if (c.sof) cand_valid = 0;
      else if (cand_valid && pos == cand_pos) cand_valid = 0;
      w   = restart ? 0 : pos;
      pos = (w + 1) % WORDS;
      if (w == 0) begin
        mfas = c.data[319-48-:8];
        if (aligned && seen && mfas != prev + 8'd1) mfas_err = 1;
        if (aligned) seen = 1;
        prev = mfas;
      end
      if (sof_err || mfas_err) brk = 1;
      else if (w == 0 && mfas[3:0] == 0) brk = 0;
      it.data = txg_shape(c.data, w, brk);
      it.sb = grid_sb(w);
      it.sb[SB_MFAS+:8] = mfas;
      it.sb[SB_BREAK] = brk;
      it.sof_err = sof_err;
      it.mfas_err = mfas_err;
      txg_sof_errs += sof_err;
      txg_mfas_errs += mfas_err;
      txg_exp.push_back(it);
    end
  endtask

  int txg_got_sof_errs;
  int txg_got_mfas_errs;
  int txg_latency_bad;
  longint txg_in_stamp[$];

  always @(posedge clk) begin
    if (ev_sof_err && !txg_out_valid) fail("sof error event without a word");
    if (ev_mfas_err && !txg_out_valid) fail("MFAS error event without a word");
    if (txg_out_valid) begin
      txg_item_t it;
      if (txg_exp.size() == 0) fail("transmit generator: word out with none expected");
      else begin
        it = txg_exp.pop_front();
        checks++;
        if (txg_out_data !== it.data)
          fail($sformatf("txg word %0d: data got %h want %h", txg_seen, txg_out_data, it.data));
        if (txg_out_sb !== it.sb)
          fail($sformatf("txg word %0d: sb got %h want %h", txg_seen, txg_out_sb, it.sb));
        if (ev_sof_err !== it.sof_err || ev_mfas_err !== it.mfas_err)
          fail($sformatf(
               "txg word %0d: events %b%b want %b%b",
               txg_seen,
               ev_sof_err,
               ev_mfas_err,
               it.sof_err,
               it.mfas_err
               ));
        if (cycle != txg_in_stamp[txg_seen] + TXG_CYCLES) txg_latency_bad++;
        if (txg_seen == txg_move_word && txg_out_sb[SB_SOF]) txg_move_seen = 1;
        txg_got_sof_errs += ev_sof_err;
        txg_got_mfas_errs += ev_mfas_err;
        txg_seen++;
      end
    end
  end

  task automatic run_txg(int unsigned pct);
    int id = 0;
    int m = 8'hFA;
    int start;
    txg_stream.delete();
    txg_exp.delete();
    txg_in_stamp.delete();
    // free-running grid before the client starts
    for (int w = 0; w < 150; w++) begin
      client_t c;
      c.data = {10{$urandom}};
      c.sof  = 0;
      txg_stream.push_back(c);
    end
    for (int i = 0; i < 8; i++) client_frame(id++, WORDS, (m++) & 255);
    // one early sof, then back on the grid
    client_frame(id++, 200, (m++) & 255);
    client_frame(id++, 208, (m++) & 255);
    for (int i = 0; i < 3; i++) client_frame(id++, WORDS, (m++) & 255);
    // two frames at another phase, then back
    client_frame(id++, 100, (m++) & 255);
    client_frame(id++, WORDS, (m++) & 255);
    client_frame(id++, 308, (m++) & 255);
    for (int i = 0; i < 3; i++) client_frame(id++, WORDS, (m++) & 255);
    // three frames at another phase move the grid
    client_frame(id++, 300, (m++) & 255);
    client_frame(id++, WORDS, (m++) & 255);
    client_frame(id++, WORDS, (m++) & 255);
    txg_move_word = txg_stream.size();
    for (int i = 0; i < 6; i++) client_frame(id++, WORDS, (m++) & 255);
    // MFAS jumps forward and back
    m += 5;
    for (int i = 0; i < 8; i++) client_frame(id++, WORDS, (m++) & 255);
    m -= 3;
    for (int i = 0; i < 20; i++) client_frame(id++, WORDS, (m++) & 255);
    // a missing sof
    client_frame(id++, WORDS, (m++) & 255, 1'b0);
    for (int i = 0; i < 20; i++) client_frame(id++, WORDS, (m++) & 255);
    txg_model();

    do_reset();
    valid_pct = pct;
    txg_seen = 0;
    txg_got_sof_errs = 0;
    txg_got_mfas_errs = 0;
    txg_latency_bad = 0;
    txg_move_seen = 0;
    foreach (txg_stream[n]) begin
      while (!take_valid()) begin
        txg_in_valid <= 1'b0;
        txg_in_sof   <= 1'b0;
        @(posedge clk);
      end
      txg_in_valid <= 1'b1;
      txg_in_sof   <= txg_stream[n].sof;
      txg_in_data  <= txg_stream[n].data;
      txg_in_stamp.push_back(cycle + 1);
      @(posedge clk);
    end
    txg_in_valid <= 1'b0;
    txg_in_sof   <= 1'b0;
    repeat (10) @(posedge clk);
    if (txg_exp.size() != 0) fail($sformatf("txg: %0d words never came out", txg_exp.size()));
    // six misplaced sof by construction, the last of them moves the grid
    if (txg_sof_errs != 6 || txg_got_sof_errs != 6)
      fail($sformatf("sof errors: model %0d design %0d, want 6", txg_sof_errs, txg_got_sof_errs));
    if (txg_got_mfas_errs != txg_mfas_errs || txg_mfas_errs < 2)
      fail($sformatf("MFAS errors: model %0d design %0d", txg_mfas_errs, txg_got_mfas_errs));
    if (!txg_move_seen) fail("grid did not move on the third sof at the new phase");
    if (txg_latency_bad != 0)
      fail($sformatf("txg latency not %0d cycles on %0d words", TXG_CYCLES, txg_latency_bad));
    $display("transmit generator at %0d%% valid: %0d words, %0d sof and %0d MFAS errors", pct,
             txg_seen, txg_got_sof_errs, txg_got_mfas_errs);
  endtask

  // ------------------------------------------------------------------
  // receive framing with directed FAS, LALIGN and MFAS faults

  typedef struct {
    logic [319:0] data;
    logic [69:0]  sb;
  } rx_word_t;

  typedef struct {
    logic [319:0] data;
    logic [69:0]  sb;
    bit           check_state;
    bit           check_data;
    bit           oof,         lof, oom, lom;
    bit           fas_err;
    int           frame;
    longint       stamp;
  } rx_item_t;

  rx_word_t rx_stream[$];
  rx_item_t rx_exp[$];
  int rx_seen;
  int rx_got_fas_errs;
  int rx_fas_errs;
  longint rx_in_stamp[$];

  // per-frame state after its frame start, from the model, for the directed checks
  bit rx_oof_at[int];
  bit rx_lof_at[int];
  bit rx_oom_at[int];
  bit rx_lom_at[int];
  bit rx_break_at[int];

  // frame faults
  bit fault_fas[int];
  bit fault_lalign[int];
  bit fault_nosof[int];
  int fault_mfas[int];
  int short_len[int];

  task automatic rx_build(int frames, int skip);
    byte unsigned fr[];
    byte unsigned sc[];
    int unsigned mf = 8'hFE;
    fr = new[FRAME_BYTES];
    for (int f = 0; f < frames; f++) begin
      int len;
      for (int b = 0; b < FRAME_BYTES; b++) fr[b] = rnd_byte(5000 + f, b);
      fr[0] = 8'hF6;
      fr[1] = 8'hF6;
      fr[2] = 8'hF6;
      fr[3] = 8'h28;
      fr[4] = 8'h28;
      fr[5] = 8'h28;
      // after frame 84 the far end's multiframe is 7 ahead
      if (f == 85) mf += 7;
      fr[6] = fault_mfas.exists(f) ? fault_mfas[f] : mf[7:0];
      mf++;
      if (fault_fas.exists(f)) fr[1+f%5] ^= 8'h10;
      sc = fr;
      kd_m_scramble(sc);
      len = short_len.exists(f) ? short_len[f] : WORDS;
      for (int w = (f == 0 ? skip : 0); w < len; w++) begin
        rx_word_t x;
        rx_item_t e;
        x.data = word_of(sc, w);
        x.sb = '0;
        x.sb[SB_SOF] = (w == 0) && !fault_nosof.exists(f);
        x.sb[SB_WIDX+:9] = w[8:0];
        x.sb[SB_FNUM+:8] = f % 240;
        x.sb[SB_LALIGN] = !fault_lalign.exists(f);
        rx_stream.push_back(x);
        e.data = word_of(fr, w);
        e.sb = x.sb;
        e.frame = f;
        rx_exp.push_back(e);
      end
    end
  endtask

  // reference state machines
  task automatic rx_model();
    bit oof_s = 1, lof_s = 0, oom_s = 1, lom_s = 0;
    int fas_run = 0, mf_run = 0, lof_p = 0, lom_p = 0;
    logic [7:0] fly = 0, prev = 0;
    int pos = 0;
    bit grid_known = 0;
    bit frame0 = 1;
    rx_fas_errs = 0;
    foreach (rx_exp[n]) begin
      bit brk = 0;
      bit sof;
      int w;
      sof = rx_stream[n].sb[SB_SOF] && rx_stream[n].sb[SB_LALIGN];
      // words ahead of the first frame start are descrambled at a guessed phase
      grid_known |= sof;
      rx_exp[n].check_data = grid_known;
      if (sof && pos != 0) brk = 1;
      w   = sof ? 0 : pos;
      pos = (w + 1) % WORDS;
      if (w == 0) begin
        bit ok;
        bit oof_new, oom_new;
        logic [7:0] m;
        ok = sof && rx_stream[n].data[319-:48] == 48'hF6F6F6282828;
        rx_fas_errs += !ok;
        oof_new = oof_s;
        if (ok != oof_s) fas_run = 0;
        else begin
          fas_run++;
          if (fas_run == (oof_s ? 2 : 5)) begin
            oof_new = !oof_s;
            fas_run = 0;
          end
        end
        if (frame0 || oof_new != oof_s) lof_p = 0;
        else begin
          lof_p++;
          if (lof_p >= (oof_s ? cfg_lof_set : cfg_lof_clr)) lof_s = oof_s;
        end
        m = rx_exp[n].data[319-48-:8];
        oom_new = oom_s;
        if (!oom_s) begin
          if (m == fly + 8'd1) mf_run = 0;
          else begin
            mf_run++;
            if (mf_run == 5) begin
              oom_new = 1;
              mf_run  = 0;
            end
          end
          fly = fly + 8'd1;
        end else begin
          if (m == prev + 8'd1) begin
            mf_run++;
            if (mf_run == 2) begin
              oom_new = 0;
              mf_run  = 0;
              if (m != fly + 8'd1) brk = 1;
              fly = m;
            end else fly = fly + 8'd1;
          end else begin
            mf_run = 0;
            fly = fly + 8'd1;
          end
        end
        prev = m;
        if (frame0 || oom_new != oom_s) lom_p = 0;
        else begin
          lom_p++;
          if (lom_p >= (oom_s ? cfg_lom_set : cfg_lom_clr)) lom_s = oom_s;
        end
        oof_s = oof_new;
        oom_s = oom_new;
        frame0 = 0;
        rx_exp[n].check_state = 1;
        rx_exp[n].fas_err = !ok;
        if (sof || !rx_oof_at.exists(rx_exp[n].frame)) begin
          rx_oof_at[rx_exp[n].frame] = oof_s;
          rx_lof_at[rx_exp[n].frame] = lof_s;
          rx_oom_at[rx_exp[n].frame] = oom_s;
          rx_lom_at[rx_exp[n].frame] = lom_s;
        end
      end else begin
        rx_exp[n].check_state = 0;
        rx_exp[n].fas_err = 0;
      end
      if (brk) rx_break_at[rx_exp[n].frame] = 1;
      rx_exp[n].sb[SB_SOF] = (w == 0);
      rx_exp[n].sb[SB_WIDX+:9] = w[8:0];
      rx_exp[n].sb[SB_MFAS+:8] = fly;
      rx_exp[n].sb[SB_INF] = !oof_s;
      rx_exp[n].sb[SB_INM] = !oom_s;
      rx_exp[n].sb[SB_BREAK] = brk;
      rx_exp[n].oof = oof_s;
      rx_exp[n].lof = lof_s;
      rx_exp[n].oom = oom_s;
      rx_exp[n].lom = lom_s;
    end
  endtask

  int rx_latency_bad;
  bit rx_seen_oof[int];
  bit rx_seen_lof[int];
  bit rx_seen_oom[int];
  bit rx_seen_lom[int];
  bit rx_seen_break[int];
  int rx_first_lof;
  int rx_first_lom;
  int rx_sof_off_grid;

  always @(posedge clk) begin
    if (ev_fas_err) rx_got_fas_errs++;
    if (rx_out_valid) begin
      rx_item_t it;
      if (rx_exp.size() == 0) fail("receive: word out with none expected");
      else begin
        it = rx_exp.pop_front();
        checks++;
        if (it.check_data && rx_out_data !== it.data)
          fail($sformatf(
               "rx word %0d frame %0d: data got %h want %h", rx_seen, it.frame, rx_out_data, it.data
               ));
        if (rx_out_sb !== it.sb)
          fail($sformatf(
               "rx word %0d frame %0d: sb got %h want %h", rx_seen, it.frame, rx_out_sb, it.sb));
        if (it.check_state && {oof, lof, oom, lom} !== {it.oof, it.lof, it.oom, it.lom})
          fail($sformatf(
               "rx frame %0d: oof lof oom lom %b%b%b%b want %b%b%b%b",
               it.frame,
               oof,
               lof,
               oom,
               lom,
               it.oof,
               it.lof,
               it.oom,
               it.lom
               ));
        if (it.check_state) begin
          rx_seen_oof[it.frame] = oof;
          rx_seen_lof[it.frame] = lof;
          rx_seen_oom[it.frame] = oom;
          rx_seen_lom[it.frame] = lom;
        end
        if (rx_out_sb[SB_BREAK]) rx_seen_break[it.frame] = 1;
        if (lof && rx_first_lof < 0) rx_first_lof = rx_seen;
        if (lom && rx_first_lom < 0) rx_first_lom = rx_seen;
        if (rx_out_sb[SB_SOF] && rx_seen % WORDS != 0) rx_sof_off_grid++;
        if (cycle != rx_in_stamp[rx_seen] + RX_CYCLES) rx_latency_bad++;
        rx_seen++;
      end
    end
  end

  // hand-worked outcomes at the thresholds, with LOF 3/4 and LOM 2/3 frames
  task automatic rx_expect(string what, int f, bit got, bit want);
    checks++;
    if (got !== want) fail($sformatf("frame %0d: %s is %b, want %b", f, what, got, want));
  endtask

  // With skip the line starts inside frame 0, and only the model is compared.
  task automatic run_rx(int unsigned pct, int unsigned skip = 0);
    int frames = 130;
    rx_clear();
    // four errored FAS keep IF, five give OOF, and OOF held 3 frames gives LOF
    for (int f = 10; f <= 13; f++) fault_fas[f] = 1;
    for (int f = 20; f <= 27; f++) fault_fas[f] = 1;
    for (int f = 28; f <= 30; f++) fault_lalign[f] = 1;
    // one correct FAS inside OOF is not enough
    for (int f = 40; f <= 44; f++) fault_fas[f] = 1;
    fault_lalign[46] = 1;
    // one MFAS error, four errors, then five and a new alignment
    fault_mfas[60]   = 8'h33;
    for (int f = 70; f <= 73; f++) fault_mfas[f] = 8'h10 + f;
    for (int f = 80; f <= 84; f++) fault_mfas[f] = 8'h90 + 3 * f;
    // a frame start that jumps, and one that goes missing
    short_len[100]   = 200;
    fault_nosof[110] = 1;
    rx_build(frames, skip);
    rx_model();
    rx_drive(pct);

    if (skip != 0) begin
      $display("receive at %0d%% valid from word %0d of frame 0: %0d words, %0d FAS error events",
               pct, skip, rx_seen, rx_got_fas_errs);
      return;
    end
    rx_expect("OOF after reset and one FAS", 0, rx_seen_oof[0], 1);
    rx_expect("OOF after two correct FAS", 1, rx_seen_oof[1], 0);
    rx_expect("OOF after four errored FAS", 13, rx_seen_oof[13], 0);
    rx_expect("OOF after four errored FAS", 20 + 3, rx_seen_oof[23], 0);
    rx_expect("OOF after five errored FAS", 24, rx_seen_oof[24], 1);
    rx_expect("LOF two frames into OOF", 26, rx_seen_lof[26], 0);
    rx_expect("LOF three frames into OOF", 27, rx_seen_lof[27], 1);
    rx_expect("OOF with LALIGN low", 30, rx_seen_oof[30], 1);
    rx_expect("OOF after one correct FAS", 31, rx_seen_oof[31], 1);
    rx_expect("OOF after two correct FAS", 32, rx_seen_oof[32], 0);
    rx_expect("LOF three frames into IF", 35, rx_seen_lof[35], 1);
    rx_expect("LOF four frames into IF", 36, rx_seen_lof[36], 0);
    rx_expect("OOF at the fifth error", 44, rx_seen_oof[44], 1);
    rx_expect("OOF after correct, LALIGN low", 46, rx_seen_oof[46], 1);
    rx_expect("OOF after two correct FAS", 48, rx_seen_oof[48], 0);
    rx_expect("OOM at start", 1, rx_seen_oom[1], 1);
    rx_expect("OOM after two in sequence", 2, rx_seen_oom[2], 0);
    rx_expect("BREAK on the new multiframe alignment", 2, rx_seen_break.exists(2), 1);
    rx_expect("OOM after one MFAS error", 60, rx_seen_oom[60], 0);
    rx_expect("BREAK after one MFAS error", 60, rx_seen_break.exists(60) || rx_seen_break.exists(61
              ), 0);
    rx_expect("OOM after four MFAS errors", 73, rx_seen_oom[73], 0);
    rx_expect("OOM after five MFAS errors", 84, rx_seen_oom[84], 1);
    rx_expect("LOM one frame into OOM", 85, rx_seen_lom[85], 0);
    rx_expect("LOM two frames into OOM", 86, rx_seen_lom[86], 1);
    rx_expect("OOM after two at the new alignment", 87, rx_seen_oom[87], 0);
    rx_expect("BREAK at the new alignment", 87, rx_seen_break.exists(87), 1);
    rx_expect("LOM two frames into IM", 89, rx_seen_lom[89], 1);
    rx_expect("LOM three frames into IM", 90, rx_seen_lom[90], 0);
    rx_expect("BREAK where the frame start jumps", 101, rx_seen_break.exists(101), 1);
    rx_expect("OOF after the jump", 101, rx_seen_oof[101], 0);
    $display("receive at %0d%% valid: %0d frames, %0d words, %0d FAS error events", pct, frames,
             rx_seen, rx_got_fas_errs);
  endtask

  function automatic void rx_clear();
    rx_stream.delete();
    rx_exp.delete();
    rx_in_stamp.delete();
    rx_oof_at.delete();
    rx_lof_at.delete();
    rx_oom_at.delete();
    rx_lom_at.delete();
    rx_break_at.delete();
    rx_seen_oof.delete();
    rx_seen_lof.delete();
    rx_seen_oom.delete();
    rx_seen_lom.delete();
    rx_seen_break.delete();
  endfunction

  // reset, then the stream at pct valid
  task automatic rx_drive(int unsigned pct);
    do_reset();
    valid_pct = pct;
    rx_seen = 0;
    rx_got_fas_errs = 0;
    rx_latency_bad = 0;
    rx_first_lof = -1;
    rx_first_lom = -1;
    rx_sof_off_grid = 0;
    foreach (rx_stream[n]) begin
      while (!take_valid()) begin
        rx_in_valid <= 1'b0;
        @(posedge clk);
      end
      rx_in_valid <= 1'b1;
      rx_in_data <= rx_stream[n].data;
      rx_in_sb <= rx_stream[n].sb;
      rx_in_stamp.push_back(cycle + 1);
      @(posedge clk);
    end
    rx_in_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (rx_exp.size() != 0) fail($sformatf("rx: %0d words never came out", rx_exp.size()));
    if (rx_latency_bad != 0)
      fail($sformatf("rx latency not %0d cycles on %0d words", RX_CYCLES, rx_latency_bad));
    if (rx_got_fas_errs != rx_fas_errs)
      fail($sformatf("FAS error events %0d, model %0d", rx_got_fas_errs, rx_fas_errs));
  endtask

  // Lanes never aligned after reset: the lane unit gives zero words with LALIGN low and its own frame
  // starts lane_phase words into the stream. The grid must start on the first word, and LOF and LOM
  // must show first on frame starts LOF_SET and LOM_SET, frame 0 being the one that declared OOF.
  task automatic run_rx_unaligned(int unsigned pct, int unsigned lane_phase);
    int frames = 6;
    rx_clear();
    for (int n = 0; n < frames * WORDS; n++) begin
      rx_word_t x;
      rx_item_t e;
      int w = (n + WORDS - lane_phase) % WORDS;
      x.data = '0;
      x.sb = '0;
      x.sb[SB_SOF] = (w == 0);
      x.sb[SB_WIDX+:9] = w[8:0];
      rx_stream.push_back(x);
      e.data = '0;
      e.sb = x.sb;
      e.frame = n / WORDS;
      rx_exp.push_back(e);
    end
    rx_model();
    rx_drive(pct);

    checks += 3;
    if (rx_first_lof != cfg_lof_set * WORDS)
      fail($sformatf(
           "lanes never aligned: LOF first on word %0d, want %0d", rx_first_lof, cfg_lof_set * WORDS
           ));
    if (rx_first_lom != cfg_lom_set * WORDS)
      fail($sformatf(
           "lanes never aligned: LOM first on word %0d, want %0d", rx_first_lom, cfg_lom_set * WORDS
           ));
    if (rx_sof_off_grid != 0 || rx_seen_break.size() != 0)
      fail($sformatf(
           "lanes never aligned: %0d frame starts off the grid, %0d frames with BREAK",
           rx_sof_off_grid,
           rx_seen_break.size()
           ));
    $display(
        "receive at %0d%% valid, lanes never aligned, lane frame start at word %0d: LOF on word %0d, LOM on word %0d",
        pct, lane_phase, rx_first_lof, rx_first_lom);
  endtask

  initial begin
    string part;
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    if (!$value$plusargs("PART=%s", part)) part = "all";
    if (part == "scr" || part == "all") begin
      run_scr(6, 100);
      run_scr(6, 70);
    end
    if (part == "txg" || part == "all") begin
      run_txg(100);
      run_txg(75);
    end
    if (part == "rx" || part == "all") begin
      run_rx(100);
      run_rx(80);
      run_rx(90, 1 + $urandom_range(400));
      run_rx_unaligned(82, 6);
      run_rx_unaligned(100, 1 + $urandom_range(406));
    end
    if (errors == 0 && checks > 0) $display("KD-PASS tb_frm %s checks=%0d", part, checks);
    else $display("KD-FAIL tb_frm %s errors=%0d", part, errors);
    $finish;
  end

endmodule
