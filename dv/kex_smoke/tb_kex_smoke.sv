// Channel smoke test: the transmit words loop back into the receiver, so
// every message sent must come back to software exactly as written
`timescale 1ns / 1ps
module tb_kex_smoke;

  `include "kd_kex.vh"

  logic pclk = 1'b0;
  always #5 pclk = ~pclk;

  logic         presetn = 1'b0;
  logic         reg_req = 1'b0;
  logic         reg_write = 1'b0;
  logic [  7:0] reg_addr = '0;
  logic [ 31:0] reg_wdata = '0;
  logic [  3:0] reg_strb = 4'hF;
  wire  [ 31:0] reg_rdata;
  wire          reg_err;
  logic         key_ld_tx = 1'b0;
  logic         key_ld_rx = 1'b0;
  logic [255:0] key_ld_key = '0;
  logic [ 63:0] key_ld_seq = '0;
  wire          key_ld_refuse;
  logic         zeroize = 1'b0;
  logic         snap = 1'b0;
  logic         snap_clear = 1'b0;
  logic         inj_tag = 1'b0;
  logic         inj_tx_single = 1'b0;
  logic         inj_tx_double = 1'b0;
  logic         inj_rx_single = 1'b0;
  logic         inj_rx_double = 1'b0;
  wire          irq;
  wire          tx_en;
  wire          rx_en;
  wire  [ 31:0] line_tx_word;
  wire          line_tx_valid;
  logic         line_tx_take = 1'b0;
  logic         line_ready = 1'b0;
  logic         line_tx_underrun = 1'b0;
  logic         line_rx_valid = 1'b0;
  logic [ 31:0] line_rx_word = '0;
  logic         line_rx_gap = 1'b0;

  kd_kex u_dut (
      .pclk            (pclk),
      .presetn         (presetn),
      .reg_req         (reg_req),
      .reg_write       (reg_write),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_strb        (reg_strb),
      .reg_rdata       (reg_rdata),
      .reg_err         (reg_err),
      .key_ld_tx       (key_ld_tx),
      .key_ld_rx       (key_ld_rx),
      .key_ld_key      (key_ld_key),
      .key_ld_seq      (key_ld_seq),
      .key_ld_refuse   (key_ld_refuse),
      .zeroize         (zeroize),
      .snap            (snap),
      .snap_clear      (snap_clear),
      .inj_tag         (inj_tag),
      .inj_tx_single   (inj_tx_single),
      .inj_tx_double   (inj_tx_double),
      .inj_rx_single   (inj_rx_single),
      .inj_rx_double   (inj_rx_double),
      .irq             (irq),
      .tx_en           (tx_en),
      .rx_en           (rx_en),
      .line_tx_word    (line_tx_word),
      .line_tx_valid   (line_tx_valid),
      .line_tx_take    (line_tx_take),
      .line_ready      (line_ready),
      .line_tx_underrun(line_tx_underrun),
      .line_rx_valid   (line_rx_valid),
      .line_rx_word    (line_rx_word),
      .line_rx_gap     (line_rx_gap)
  );

  int errors = 0;

  // APB access phase of one cycle, data sampled at its end
  task automatic reg_access(input bit write, input logic [7:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    @(negedge pclk);
    reg_req   = 1'b1;
    reg_write = write;
    reg_addr  = addr;
    reg_wdata = wdata;
    @(posedge pclk);
    rdata = reg_rdata;
    err   = reg_err;
    @(negedge pclk);
    reg_req = 1'b0;
  endtask

  task automatic reg_wr(input logic [7:0] addr, input logic [31:0] wdata, input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    reg_access(1'b1, addr, wdata, rdata, err);
    if (err != expect_err) begin
      $error("write %h = %h: pslverr %0d, expected %0d", addr, wdata, err, expect_err);
      errors++;
    end
  endtask

  task automatic reg_rd(input logic [7:0] addr, output logic [31:0] rdata,
                        input bit expect_err = 0);
    bit err;
    reg_access(1'b0, addr, 32'd0, rdata, err);
    if (err != expect_err) begin
      $error("read %h: pslverr %0d, expected %0d", addr, err, expect_err);
      errors++;
    end
  endtask

  task automatic wait_status(input int bit_index, input bit value, input int limit);
    logic [31:0] status;
    for (int i = 0; i < limit; i++) begin
      reg_rd(KD_KEX_STATUS, status);
      if (status[bit_index] == value) return;
    end
    $error("STATUS bit %0d did not become %0d", bit_index, value);
    errors++;
  endtask

  // line model: a two-word buffer taken at the frame period, flags when empty
  int period = 29;
  int corrupt_in = -1;
  int gap_in = -1;
  int words_sent = 0;
  logic [31:0] line_buf[$];
  logic [31:0] line_log[$];
  logic [31:0] inject_q[$];
  bit logging = 0;

  always @(posedge pclk) begin
    line_tx_take <= 1'b0;
    if (line_ready && line_tx_valid && !line_tx_take && line_buf.size() < 2) begin
      line_buf.push_back(line_tx_word);
      line_tx_take <= 1'b1;
    end
  end

  initial begin
    static int tick = 0;
    forever begin
      @(posedge pclk);
      line_rx_valid    <= 1'b0;
      line_tx_underrun <= 1'b0;
      tick++;
      if (tick >= period && line_ready) begin
        logic [31:0] word;
        tick = 0;
        if (inject_q.size() != 0) begin
          word = inject_q.pop_front();
        end else if (line_buf.size() != 0) begin
          word = line_buf.pop_front();
        end else begin
          word = KD_KEX_IDLE_WORD;
          line_tx_underrun <= tx_en;
        end
        // the corruption or gap lands on a word inside a frame
        if (word != KD_KEX_IDLE_WORD && corrupt_in >= 0) begin
          if (corrupt_in == 0) word[0] = !word[0];
          corrupt_in--;
        end
        line_rx_gap <= 1'b0;
        if (word != KD_KEX_IDLE_WORD && gap_in >= 0) begin
          line_rx_gap <= (gap_in == 0);
          gap_in--;
        end
        words_sent++;
        if (logging) line_log.push_back(word);
        line_rx_valid <= 1'b1;
        line_rx_word  <= word;
      end
    end
  end

  // messages
  typedef struct {
    int len;
    logic [7:0] kind;
    logic [7:0] bytes[256];
  } msg_t;

  msg_t sent[$];

  function automatic logic [7:0] dense_byte();
    case ($urandom_range(
        0, 3
    ))
      0: return 8'h7E;
      1: return 8'h7D;
      default: return 8'($urandom);
    endcase
  endfunction

  task automatic send_msg(input int len);
    msg_t m;
    logic [31:0] status;
    m.len  = len;
    m.kind = 8'($urandom);
    for (int i = 0; i < 256; i++) m.bytes[i] = (i < len) ? dense_byte() : 8'h00;
    do reg_rd(KD_KEX_STATUS, status); while (!status[KD_KEX_ST_FILL]);
    for (int w = 0; w < (len + 3) / 4; w++) begin
      reg_wr(KD_KEX_TX_DATA, {m.bytes[4*w], m.bytes[4*w+1], m.bytes[4*w+2], m.bytes[4*w+3]});
    end
    reg_wr(KD_KEX_SEND, {8'd0, m.kind, 16'(len)});
    sent.push_back(m);
  endtask

  int received = 0;

  task automatic receive_msg(input int limit);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] word;
    msg_t m;
    int i;
    for (i = 0; i < limit; i++) begin
      reg_rd(KD_KEX_STATUS, status);
      if (status[KD_KEX_ST_RX_READY]) break;
      repeat (20) @(posedge pclk);
    end
    if (i == limit) begin
      $error("no message arrived");
      errors++;
      return;
    end
    m = sent.pop_front();
    reg_rd(KD_KEX_RX_INFO, info);
    if (info[KD_KEX_INFO_LEN+:9] != 9'(m.len) || info[KD_KEX_INFO_TYPE+:8] != m.kind ||
        !info[KD_KEX_INFO_VALID]) begin
      $error("RX_INFO %h, expected length %0d type %h", info, m.len, m.kind);
      errors++;
    end
    for (int w = 0; w < (m.len + 3) / 4 + 1; w++) begin
      logic [31:0] expected;
      reg_rd(KD_KEX_RX_DATA, word);
      expected = (4 * w < m.len) ? {m.bytes[4*w], m.bytes[4*w+1], m.bytes[4*w+2], m.bytes[4*w+3]} : 32'd0;
      if (word != expected) begin
        $error("message %0d word %0d: %h, expected %h", received, w, word, expected);
        errors++;
      end
    end
    reg_wr(KD_KEX_CMD, 32'd1 << KD_KEX_CMD_RELEASE);
    received++;
  endtask

  task automatic counter(input int index, output logic [31:0] value);
    @(negedge pclk);
    snap = 1'b1;
    @(negedge pclk);
    snap = 1'b0;
    repeat (2) @(negedge pclk);
    reg_rd(8'(KD_KEX_CNT_BASE + 4 * index), value);
  endtask

  task automatic expect_count(input int index, input int value);
    logic [31:0] count;
    counter(index, count);
    if (count != 32'(value)) begin
      $error("counter %0d is %0d, expected %0d", index, count, value);
      errors++;
    end
  endtask

  int lens[] = '{1, 15, 16, 17, 255, 256, 64, 4};

  task automatic load_keys(input logic [63:0] tx_start, input logic [63:0] floor);
    key_ld_key = {8{32'hC0DE_0000 + 32'($urandom_range(0, 255))}};
    @(negedge pclk);
    key_ld_seq = tx_start;
    key_ld_tx  = 1'b1;
    @(negedge pclk);
    key_ld_tx  = 1'b0;
    key_ld_seq = floor;
    key_ld_rx  = 1'b1;
    @(negedge pclk);
    key_ld_rx = 1'b0;
    wait_status(KD_KEX_ST_TX_KEY_VALID, 1'b1, 100);
    wait_status(KD_KEX_ST_RX_KEY_VALID, 1'b1, 100);
  endtask

  task automatic pulse(ref logic signal);
    @(negedge pclk);
    signal = 1'b1;
    @(negedge pclk);
    signal = 1'b0;
  endtask

  task automatic expect_reg(input logic [7:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    reg_rd(addr, rdata);
    if (rdata != value) begin
      $error("register %h is %h, expected %h", addr, rdata, value);
      errors++;
    end
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    for (int i = 0; i < 4000; i++) begin
      reg_rd(KD_KEX_STATUS, status);
      if (status[KD_KEX_ST_TX_QUEUED+:KD_KEX_ST_TX_QUEUED_W] == 0 && !status[KD_KEX_ST_ENGINE_BUSY])
        break;
    end
    wait (inject_q.size() == 0);
    repeat (20 * period) @(posedge pclk);
  endtask

  initial begin
    logic [31:0] value;
    string test;
    if (!$value$plusargs("PERIOD=%d", period)) period = 29;
    if (!$value$plusargs("TEST=%s", test)) test = "basic";
    repeat (5) @(posedge pclk);
    presetn = 1'b1;
    line_ready = 1'b1;

    // slot 0 is the fill slot from the first access, nothing to read yet, no send before a key
    expect_reg(KD_KEX_SLOTS, 32'h0000_0001);
    reg_rd(KD_KEX_RX_DATA, value, 1);
    reg_wr(KD_KEX_SEND, 32'd4, 1);
    reg_wr(KD_KEX_CMD, 32'd1 << KD_KEX_CMD_RELEASE, 1);

    reg_wr(KD_KEX_TX_ID, 32'h1122_3344);
    reg_wr(KD_KEX_RX_ID, 32'h1122_3344);
    load_keys(64'd100, 64'd50);
    reg_wr(KD_KEX_CTRL, 32'h3);

    case (test)
      "basic": begin
        // one at a time, then four queued
        foreach (lens[i]) begin
          send_msg(lens[i]);
          receive_msg(2000);
        end
        for (int i = 0; i < 4; i++) send_msg($urandom_range(1, 256));
        for (int i = 0; i < 4; i++) receive_msg(2000);
        expect_reg(KD_KEX_TX_SEQ_LO, 32'd100 + 32'(lens.size()) + 4);
        expect_reg(KD_KEX_RX_FLOOR_LO, 32'd99 + 32'(lens.size()) + 4);

        // a corrupted word costs that message and counts an FCS drop
        corrupt_in = 3;
        send_msg(40);
        void'(sent.pop_back());
        wait_idle();
        expect_count(KD_KEX_CNT_DROP_FCS, 1);
        expect_count(KD_KEX_CNT_TX_SENT, lens.size() + 5);
        expect_count(KD_KEX_CNT_RX_ACCEPTED, lens.size() + 4);
        expect_count(KD_KEX_CNT_REFUSED, 1);
      end

      "replay": begin
        // a frame that passed, sent again before and after a later message
        logging = 1;
        send_msg(20);
        receive_msg(2000);
        wait_idle();
        logging = 0;
        foreach (line_log[i]) inject_q.push_back(line_log[i]);
        wait_idle();
        send_msg(30);
        receive_msg(2000);
        foreach (line_log[i]) inject_q.push_back(line_log[i]);
        wait_idle();
        expect_count(KD_KEX_CNT_DROP_REPLAY, 2);
        expect_count(KD_KEX_CNT_DROP_LEN, 0);
        expect_count(KD_KEX_CNT_DROP_FCS, 0);
        expect_count(KD_KEX_CNT_DROP_TAG, 0);
        expect_count(KD_KEX_CNT_DROP_ABORT, 0);
        expect_count(KD_KEX_CNT_RX_ACCEPTED, 2);
        expect_reg(KD_KEX_RX_FLOOR_LO, 32'd101);
      end

      "overrun": begin
        // a receiver that does not release its slots
        for (int i = 0; i < 5; i++) begin
          send_msg(8);
          wait_idle();
        end
        expect_count(KD_KEX_CNT_DROP_OVERRUN, 1);
        expect_reg(KD_KEX_STATUS, 32'h0010_6901 | (32'(u_dut.fill_slot) << 1));
        for (int i = 0; i < 4; i++) receive_msg(10);
        void'(sent.pop_front());
      end

      "exhaust": begin
        wait_idle();
        @(negedge pclk);
        key_ld_key = {8{32'h5EED_0001}};
        key_ld_seq = 64'hFFFF_FFFF_FFFF_FFFE;
        key_ld_tx  = 1'b1;
        @(negedge pclk);
        key_ld_tx = 1'b0;
        wait_status(KD_KEX_ST_TX_KEY_VALID, 1'b1, 100);
        send_msg(4);
        reg_wr(KD_KEX_TX_DATA, 32'h0102_0304);
        reg_wr(KD_KEX_SEND, 32'd4, 1);
        expect_reg(KD_KEX_TX_SEQ_HI, 32'hFFFF_FFFF);
        expect_reg(KD_KEX_TX_SEQ_LO, 32'hFFFF_FFFF);
        wait_idle();
        expect_count(KD_KEX_CNT_TX_SENT, 1);
        expect_count(KD_KEX_CNT_REFUSED, 2);
        void'(sent.pop_front());
      end

      "zeroize": begin
        logic [31:0] status;
        send_msg(256);
        do reg_rd(KD_KEX_STATUS, status); while (!status[KD_KEX_ST_TX_ON_WIRE]);
        repeat (10 * period) @(posedge pclk);
        pulse(zeroize);
        reg_rd(KD_KEX_STATUS, status);
        if (!status[KD_KEX_ST_ZEROIZE_BUSY]) begin
          $error("zeroize not busy");
          errors++;
        end
        reg_wr(KD_KEX_TX_DATA, 32'd0, 1);
        wait_status(KD_KEX_ST_ZEROIZE_BUSY, 1'b0, 400);
        expect_reg(KD_KEX_TX_SEQ_LO, 32'd0);
        expect_reg(KD_KEX_RX_FLOOR_LO, 32'd0);
        expect_reg(KD_KEX_STATUS, 32'h0010_0001);
        expect_count(KD_KEX_CNT_TX_LOST, 1);
        expect_count(KD_KEX_CNT_RX_DROP_KEY, 1);
        void'(sent.pop_front());
        load_keys(64'd7, 64'd0);
        send_msg(33);
        receive_msg(2000);
      end

      "errors": begin
        // a double error in the fill slot drops the message at its job
        pulse(inj_tx_double);
        send_msg(12);
        void'(sent.pop_back());
        wait_idle();
        expect_count(KD_KEX_CNT_TX_DROP_ECC, 1);
        // a single error on receive is corrected, and counted at both reads of the receive job,
        // its hash and its decrypt
        pulse(inj_rx_single);
        send_msg(12);
        receive_msg(2000);
        expect_count(KD_KEX_CNT_ECC_CORR, 2);
        // the tag of the next message is broken
        pulse(inj_tag);
        send_msg(12);
        void'(sent.pop_back());
        wait_idle();
        expect_count(KD_KEX_CNT_DROP_TAG, 1);
        send_msg(12);
        receive_msg(2000);
        expect_count(KD_KEX_CNT_ECC_UNCORR, 1);
        // A double error in the ciphertext the job wrote back: the framer aborts the message and
        // the far end counts the abort.
        send_msg(12);
        pulse(inj_tx_double);
        void'(sent.pop_back());
        wait_idle();
        expect_count(KD_KEX_CNT_TX_DROP_ECC, 2);
        expect_count(KD_KEX_CNT_DROP_ABORT, 1);
        // a double error in a stored frame drops it at its receive job
        pulse(inj_rx_double);
        send_msg(12);
        void'(sent.pop_back());
        wait_idle();
        expect_count(KD_KEX_CNT_RX_DROP_ECC, 1);
        expect_count(KD_KEX_CNT_ECC_UNCORR, 3);
        send_msg(12);
        receive_msg(2000);
        // the underrun bit depends on when the line model's first frame falls, so it is left out
        reg_rd(KD_KEX_ALARM, value);
        if ((value & ~(32'd1 << KD_KEX_AL_UNDERRUN)) != 32'h0000_39A3) begin
          $error("KEX_ALARM %h", value);
          errors++;
        end
      end

      "txoff": begin
        // transmit switched off in mid-message, then back on
        logic [31:0] status;
        send_msg(200);
        do reg_rd(KD_KEX_STATUS, status); while (!status[KD_KEX_ST_TX_ON_WIRE]);
        repeat (10 * period) @(posedge pclk);
        reg_wr(KD_KEX_CTRL, 32'h2);
        repeat (10 * period) @(posedge pclk);
        reg_wr(KD_KEX_CTRL, 32'h3);
        void'(sent.pop_front());
        expect_count(KD_KEX_CNT_TX_LOST, 1);
        send_msg(50);
        receive_msg(2000);
        expect_count(KD_KEX_CNT_DROP_LEN, 1);
      end

      "rxkey": begin
        // A receive key load while the first message's job runs and the second is in the
        // deframer: the first is delivered under the old key, the second dropped.
        send_msg(256);
        send_msg(256);
        wait (u_dut.close_ok);
        repeat (50) @(posedge pclk);
        @(negedge pclk);
        key_ld_seq = 64'd0;
        key_ld_rx  = 1'b1;
        @(negedge pclk);
        key_ld_rx = 1'b0;
        receive_msg(2000);
        void'(sent.pop_front());
        wait_status(KD_KEX_ST_RX_KEY_BUSY, 1'b0, 400);
        expect_reg(KD_KEX_RX_FLOOR_LO, 32'd0);
        wait_idle();
        expect_count(KD_KEX_CNT_RX_DROP_KEY, 1);
        send_msg(16);
        receive_msg(2000);
        expect_reg(KD_KEX_RX_FLOOR_LO, 32'd102);
      end

      "gap": begin
        // an unqualified frame in mid-message aborts it at the receiver
        gap_in = 5;
        send_msg(64);
        void'(sent.pop_back());
        wait_idle();
        expect_count(KD_KEX_CNT_DROP_ABORT, 1);
        send_msg(64);
        receive_msg(2000);
      end

      "linecut": begin
        // the crossing goes down in mid-message, and the next message passes
        logic [31:0] status;
        send_msg(200);
        do reg_rd(KD_KEX_STATUS, status); while (!status[KD_KEX_ST_TX_ON_WIRE]);
        repeat (10 * period) @(posedge pclk);
        line_ready = 1'b0;
        line_buf.delete();
        repeat (10 * period) @(posedge pclk);
        line_ready = 1'b1;
        void'(sent.pop_front());
        wait_idle();
        expect_count(KD_KEX_CNT_TX_LOST, 1);
        expect_count(KD_KEX_CNT_DROP_ABORT, 1);
        send_msg(50);
        receive_msg(2000);
      end

      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    if (sent.size() != 0) begin
      $error("%0d messages never arrived", sent.size());
      errors++;
    end
    if (errors == 0) begin
      $display("KD-PASS kex smoke %s: %0d messages looped back", test, received);
    end else begin
      $display("KD-FAIL kex smoke %s: %0d errors", test, errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $error("timeout");
    $finish;
  end

endmodule
