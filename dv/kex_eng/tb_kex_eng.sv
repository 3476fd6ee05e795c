// kd_kex_eng against OpenSSL, with port stalls, double errors, refused floors and stops
`timescale 1ns / 1ps

module tb_kex_eng;

  `include "kd_kex.vh"

  import "DPI-C" function void kd_kex_ref_hkey(
    input byte unsigned key [32],
    inout byte unsigned hkey[16]
  );
  import "DPI-C" function void kd_kex_ref_seal(
    input byte unsigned key[32],
    input int unsigned id,
    input longint unsigned seq,
    input byte unsigned aad[12],
    input int len,
    inout byte unsigned data[256],
    inout byte unsigned tag[16]
  );
  import "DPI-C" function int kd_kex_ref_open(
    input byte unsigned key[32],
    input int unsigned id,
    input longint unsigned seq,
    input byte unsigned aad[12],
    input int len,
    inout byte unsigned data[256],
    inout byte unsigned tag[16]
  );

  localparam CYCLE_LIMIT = 1000;
  localparam BUSY_CYCLE_LIMIT = 2000;
  localparam JOB_TIMEOUT = 5000;
  localparam MESSAGES = 48;
  localparam STOPS = 40;
  localparam SLOT_ROWS = KD_KEX_SLOT_ROWS;

  // variants of a message test
  localparam V_GOOD = 0;
  localparam V_TAG = 1;
  localparam V_CIPHER = 2;
  localparam V_REPLAY = 3;
  localparam V_RX_DOUBLE = 4;
  localparam V_TX_DOUBLE = 5;
  localparam VARIANTS = 6;

  logic pclk = 1'b0;
  logic presetn = 1'b0;
  always #5 pclk = ~pclk;

  logic stop = 1'b0;
  logic job_start = 1'b0;
  logic [KD_KEX_JOB_W-1:0] job_kind = '0;
  logic job_dir = 1'b0;
  logic [KD_KEX_SLOT_W-1:0] job_slot = '0;
  logic [7:0] job_type = '0;
  logic [KD_KEX_LEN_W-1:0] job_len = '0;
  logic [KD_KEX_SEQ_W-1:0] job_seq = '0;
  logic [KD_KEX_BLK_W-1:0] job_tag = '0;
  logic [KD_KEX_KEY_W-1:0] key_tx = '0;
  logic [KD_KEX_KEY_W-1:0] key_rx = '0;
  logic [KD_KEX_BLK_W-1:0] hkey_tx = '0;
  logic [KD_KEX_BLK_W-1:0] hkey_rx = '0;
  logic [KD_KEX_ID_W-1:0] id_tx = '0;
  logic [KD_KEX_ID_W-1:0] id_rx = '0;
  logic job_busy;
  logic job_done;
  logic [KD_KEX_RES_W-1:0] job_result;
  logic [KD_KEX_BLK_W-1:0] job_out;
  logic floor_req;
  logic [KD_KEX_SEQ_W-1:0] floor_seq;
  logic floor_ok = 1'b1;
  logic mem_req;
  logic mem_dir;
  logic mem_we;
  logic [KD_KEX_ROW_W-1:0] mem_row;
  logic [KD_KEX_DATA_W-1:0] mem_wdata;
  logic mem_gnt;
  logic [KD_KEX_DATA_W-1:0] mem_rdata = '0;
  logic mem_rdouble = 1'b0;

  kd_kex_eng u_eng (
      .pclk       (pclk),
      .presetn    (presetn),
      .stop       (stop),
      .job_start  (job_start),
      .job_kind   (job_kind),
      .job_dir    (job_dir),
      .job_slot   (job_slot),
      .job_type   (job_type),
      .job_len    (job_len),
      .job_seq    (job_seq),
      .job_tag    (job_tag),
      .key_tx     (key_tx),
      .key_rx     (key_rx),
      .hkey_tx    (hkey_tx),
      .hkey_rx    (hkey_rx),
      .id_tx      (id_tx),
      .id_rx      (id_rx),
      .job_busy   (job_busy),
      .job_done   (job_done),
      .job_result (job_result),
      .job_out    (job_out),
      .floor_req  (floor_req),
      .floor_seq  (floor_seq),
      .floor_ok   (floor_ok),
      .mem_req    (mem_req),
      .mem_dir    (mem_dir),
      .mem_we     (mem_we),
      .mem_row    (mem_row),
      .mem_wdata  (mem_wdata),
      .mem_gnt    (mem_gnt),
      .mem_rdata  (mem_rdata),
      .mem_rdouble(mem_rdouble)
  );

  // slot RAMs behind the port
  // Outside a read's data cycle the port returns noise and random double flags, so the engine
  // must use them only when they are due.
  logic [KD_KEX_DATA_W-1:0] ram[2][KD_KEX_ROWS];
  bit double_row[2][KD_KEX_ROWS];
  bit gnt_always = 1'b1;
  bit gnt_busy_port = 1'b0;
  bit gnt_draw = 1'b1;
  int port_cycle = 0;
  logic read_valid = 1'b0;

  assign mem_gnt = mem_req && (gnt_always || gnt_draw);

  // port monitor of the running job
  bit cur_dir;
  int cur_slot;
  int cur_rows;
  logic [63:0] cur_seq;
  int writes_seen;
  int writes_after_double;
  int writes_stray;
  int floor_reqs;
  int floor_seq_bad;
  bit double_seen;
  int errors = 0;
  int last_stopped;

  always @(posedge pclk) begin
    // The busy port leaves the engine the cycles that neither APB (every other cycle) nor the framer
    // (one in 29, the rate at 25 MHz) takes.
    port_cycle <= port_cycle + 1;
    if (gnt_busy_port) gnt_draw <= port_cycle % 2 == 1 && port_cycle % 29 != 0;
    else gnt_draw <= $urandom_range(3) != 0;
    if (mem_req && mem_gnt && !mem_we) begin
      mem_rdata   <= ram[mem_dir][mem_row];
      mem_rdouble <= double_row[mem_dir][mem_row];
      read_valid  <= 1'b1;
    end else begin
      mem_rdata   <= $urandom;
      mem_rdouble <= $urandom_range(1);
      read_valid  <= 1'b0;
    end
    if (mem_req && mem_gnt && mem_we) begin
      ram[mem_dir][mem_row] <= mem_wdata;
      writes_seen++;
      if (double_seen) writes_after_double++;
      if (mem_dir != cur_dir || mem_row / SLOT_ROWS != cur_slot || mem_row % SLOT_ROWS >= cur_rows)
        writes_stray++;
    end
    if (read_valid && mem_rdouble) double_seen = 1'b1;
    if (floor_req) begin
      floor_reqs++;
      if (floor_seq !== cur_seq) floor_seq_bad++;
    end
  end

  task automatic fail(string what);
    $error("%s", what);
    errors++;
  endtask

  // message bytes in a slot, byte 4r+k of the slot in row r, bits 31-8k:24-8k
  function automatic byte unsigned slot_byte(bit dir, int slot, int index);
    return ram[dir][slot*SLOT_ROWS+index/4][31-8*(index%4)-:8];
  endfunction

  task automatic set_slot_byte(bit dir, int slot, int index, byte unsigned value);
    ram[dir][slot*SLOT_ROWS+index/4][31-8*(index%4)-:8] = value;
  endtask

  function automatic logic [127:0] bytes_to_block(byte unsigned data[16]);
    logic [127:0] block;
    for (int i = 0; i < 16; i++) block[127-8*i-:8] = data[i];
    return block;
  endfunction

  function automatic void key_to_bytes(logic [255:0] key, output byte unsigned data[32]);
    for (int i = 0; i < 32; i++) data[i] = key[255-8*i-:8];
  endfunction

  function automatic logic [255:0] random_key();
    logic [255:0] key;
    for (int i = 0; i < 8; i++) key[32*i+:32] = $urandom;
    return key;
  endfunction

  function automatic logic [127:0] random_block();
    logic [127:0] block;
    for (int i = 0; i < 4; i++) block[32*i+:32] = $urandom;
    return block;
  endfunction

  // One job from start to done. With stop_at >= 0, stop rises in that cycle of the job and holds
  // for stop_hold cycles, and the job must then end without done. Cycles count from the start
  // cycle to the done cycle, both included.
  task automatic run_job(input logic [1:0] kind, input bit dir, input int slot, input int len,
                         input logic [7:0] mtype, input logic [63:0] seq, input logic [127:0] tag,
                         input int stop_at, input int stop_hold, output logic [1:0] result,
                         output logic [127:0] out, output int cycles);
    int cycle;
    cur_dir = dir;
    cur_slot = slot;
    cur_rows = (len + 3) / 4;
    cur_seq = seq;
    writes_seen = 0;
    writes_after_double = 0;
    writes_stray = 0;
    floor_reqs = 0;
    floor_seq_bad = 0;
    double_seen = 1'b0;
    last_stopped = 0;

    @(negedge pclk);
    if (job_busy) fail("engine busy before job start");
    job_start = 1'b1;
    job_kind = kind;
    job_dir = dir;
    job_slot = slot[1:0];
    job_len = len[8:0];
    job_type = mtype;
    job_seq = seq;
    job_tag = tag;
    cycle = 0;
    result = KD_KEX_RES_OK;
    out = '0;
    cycles = 0;

    // the engine keeps its own copy, so the inputs change after the start cycle
    forever begin
      @(negedge pclk);
      if (cycle == 0) begin
        job_start = 1'b0;
        job_slot  = $urandom;
        job_len   = $urandom;
        job_type  = $urandom;
        job_seq   = {$urandom, $urandom};
        job_tag   = random_block();
      end
      cycle++;
      if (stop_at >= 0 && cycle == stop_at) stop = 1'b1;
      if (stop_at >= 0 && cycle == stop_at + stop_hold) stop = 1'b0;
      #1;
      if (job_done) begin
        if (stop) fail("done while stop is high");
        result = job_result;
        out = job_out;
        cycles = cycle + 1;
        break;
      end
      if (stop_at >= 0 && cycle >= stop_at + stop_hold) begin
        if (job_busy) fail("engine busy after stop");
        cycles = -1;
        last_stopped = 1;
        break;
      end
      if (cycle > JOB_TIMEOUT) begin
        fail("job timeout");
        break;
      end
    end
    @(negedge pclk);
    if (job_busy) fail("engine busy after done");
    if (writes_stray != 0) fail($sformatf("%0d writes outside the message rows", writes_stray));
    if (floor_seq_bad != 0) fail("floor_seq differs from the job's sequence number");
  endtask

  // hash key jobs for both directions, checked against E(K, 0)
  int hkey_cycles = 0;

  task automatic install_key(logic [255:0] key);
    byte unsigned key_bytes[32];
    byte unsigned h_bytes[16];
    logic [1:0] result;
    logic [127:0] out;
    int cycles;
    key_to_bytes(key, key_bytes);
    kd_kex_ref_hkey(key_bytes, h_bytes);
    key_tx = key;
    key_rx = key;
    for (int dir = 0; dir < 2; dir++) begin
      run_job(KD_KEX_JOB_HKEY, dir[0], 0, 0, 8'h00, 64'd0, '0, -1, 0, result, out, cycles);
      if (result != KD_KEX_RES_OK) fail("hash key job result");
      if (out !== bytes_to_block(h_bytes))
        fail($sformatf("hash key %032h, expected %032h", out, bytes_to_block(h_bytes)));
      if (writes_seen != 0) fail("hash key job wrote the RAM");
      if (cycles > hkey_cycles) hkey_cycles = cycles;
    end
    hkey_tx = bytes_to_block(h_bytes);
    hkey_rx = bytes_to_block(h_bytes);
  endtask

  // one message: transmit job, then the same message received in a slot of the other RAM
  int tx_cycles_max = 0;
  int rx_cycles_max = 0;
  int tx_busy_max = 0;
  int rx_busy_max = 0;
  logic [63:0] next_seq;
  int results_seen[4];

  task automatic message_test(int len, int variant, int stop_at, int stop_hold);
    int slot_tx = $urandom_range(3);
    int slot_rx = $urandom_range(3);
    logic [7:0] mtype = $urandom;
    logic [63:0] seq = next_seq;
    byte unsigned key_bytes[32];
    byte unsigned aad[12];
    byte unsigned plain[256];
    byte unsigned opened[256];
    bit tag_good;
    byte unsigned data[256];
    byte unsigned tag_bytes[16];
    logic [127:0] tag;
    logic [127:0] rx_tag;
    logic [31:0] saved[KD_KEX_ROWS];
    logic [1:0] result;
    logic [1:0] expect_rx;
    logic [127:0] out;
    int cycles;
    int double_at;

    next_seq = next_seq + 64'd1 + $urandom_range(1000);
    id_tx = $urandom;
    id_rx = id_tx;

    aad[0] = mtype;
    aad[1] = 8'h00;
    aad[2] = 8'(len >> 8);
    aad[3] = 8'(len);
    for (int i = 0; i < 8; i++) aad[4+i] = seq[63-8*i-:8];

    // plaintext, with noise in the rest of the slot
    for (int row = 0; row < SLOT_ROWS; row++) ram[0][slot_tx*SLOT_ROWS+row] = $urandom;
    for (int i = 0; i < len; i++) begin
      plain[i] = slot_byte(0, slot_tx, i);
      data[i]  = plain[i];
    end
    key_to_bytes(key_tx, key_bytes);
    kd_kex_ref_seal(key_bytes, id_tx, seq, aad, len, data, tag_bytes);
    tag = bytes_to_block(tag_bytes);

    // transmit
    for (int row = 0; row < SLOT_ROWS; row++) saved[row] = ram[0][slot_tx*SLOT_ROWS+row];
    double_at = $urandom_range(cur_rows_of(len) - 1);
    if (variant == V_TX_DOUBLE) double_row[0][slot_tx*SLOT_ROWS+double_at] = 1'b1;
    run_job(KD_KEX_JOB_TX, 1'b0, slot_tx, len, mtype, seq, '0, stop_at, stop_hold, result, out,
            cycles);
    double_row[0][slot_tx*SLOT_ROWS+double_at] = 1'b0;
    if (stop_at >= 0 && cycles < 0) return;
    results_seen[result]++;

    if (variant == V_TX_DOUBLE) begin
      if (result != KD_KEX_RES_ECC) fail($sformatf("transmit double error: result %0d", result));
      if (writes_after_double != 0) fail("transmit job wrote after a double error");
      if (out !== '0) fail("transmit job with a double error gave a tag");
      return;
    end
    if (result != KD_KEX_RES_OK) fail($sformatf("transmit len %0d: result %0d", len, result));
    if (out !== tag) fail($sformatf("transmit len %0d: tag %032h, expected %032h", len, out, tag));
    for (int i = 0; i < len; i++) begin
      byte unsigned got = slot_byte(0, slot_tx, i);
      if (got !== data[i]) begin
        fail($sformatf(
             "transmit len %0d: ciphertext byte %0d is %02h, expected %02h", len, i, got, data[i]));
        break;
      end
    end
    for (int row = cur_rows_of(len); row < SLOT_ROWS; row++) begin
      if (ram[0][slot_tx*SLOT_ROWS+row] !== saved[row])
        fail("transmit job changed a row past the message");
    end
    if (gnt_always && len == KD_KEX_MAX_LEN && cycles > tx_cycles_max) tx_cycles_max = cycles;
    if (gnt_busy_port && len == KD_KEX_MAX_LEN && cycles > tx_busy_max) tx_busy_max = cycles;

    // receive the stored ciphertext, noise beyond its length
    for (int row = 0; row < SLOT_ROWS; row++) ram[1][slot_rx*SLOT_ROWS+row] = $urandom;
    for (int i = 0; i < len; i++) set_slot_byte(1, slot_rx, i, data[i]);
    rx_tag   = tag;
    floor_ok = 1'b1;
    case (variant)
      V_TAG: rx_tag[$urandom_range(127)] ^= 1'b1;
      V_CIPHER: begin
        int index = $urandom_range(len - 1);
        byte unsigned flip = 8'h01 << $urandom_range(7);
        set_slot_byte(1, slot_rx, index, slot_byte(1, slot_rx, index) ^ flip);
      end
      V_REPLAY: floor_ok = 1'b0;
      V_RX_DOUBLE: double_row[1][slot_rx*SLOT_ROWS+double_at] = 1'b1;
      default: ;
    endcase

    // the expected verdict and plaintext come from the reference, run on the slot as stored
    for (int i = 0; i < len; i++) opened[i] = slot_byte(1, slot_rx, i);
    for (int i = 0; i < 16; i++) tag_bytes[i] = rx_tag[127-8*i-:8];
    tag_good = kd_kex_ref_open(key_bytes, id_rx, seq, aad, len, opened, tag_bytes) != 0;
    if (tag_good == (variant == V_TAG || variant == V_CIPHER))
      fail("reference verdict differs from the tampering");
    if (variant == V_RX_DOUBLE) expect_rx = KD_KEX_RES_ECC;
    else if (!tag_good) expect_rx = KD_KEX_RES_TAG;
    else if (!floor_ok) expect_rx = KD_KEX_RES_REPLAY;
    else expect_rx = KD_KEX_RES_OK;

    for (int row = 0; row < SLOT_ROWS; row++) saved[row] = ram[1][slot_rx*SLOT_ROWS+row];
    run_job(KD_KEX_JOB_RX, 1'b1, slot_rx, len, mtype, seq, rx_tag, -1, 0, result, out, cycles);
    double_row[1][slot_rx*SLOT_ROWS+double_at] = 1'b0;
    floor_ok = 1'b1;
    results_seen[result]++;
    if (result != expect_rx)
      fail($sformatf("receive len %0d: result %0d, expected %0d", len, result, expect_rx));
    if (out !== '0) fail("receive job drove job_out");
    if (expect_rx == KD_KEX_RES_OK || expect_rx == KD_KEX_RES_REPLAY) begin
      if (floor_reqs != 1) fail($sformatf("receive job: %0d floor requests", floor_reqs));
    end else if (floor_reqs != 0) begin
      fail("floor request without a matching tag");
    end
    if (expect_rx == KD_KEX_RES_OK) begin
      for (int i = 0; i < len; i++) begin
        byte unsigned got = slot_byte(1, slot_rx, i);
        if (got !== opened[i] || got !== plain[i]) begin
          fail($sformatf(
               "receive len %0d: plaintext byte %0d is %02h, expected %02h", len, i, got, plain[i]
               ));
          break;
        end
      end
      for (int row = cur_rows_of(len); row < SLOT_ROWS; row++) begin
        if (ram[1][slot_rx*SLOT_ROWS+row] !== saved[row])
          fail("receive job changed a row past the message");
      end
      if (gnt_always && len == KD_KEX_MAX_LEN && cycles > rx_cycles_max) rx_cycles_max = cycles;
      if (gnt_busy_port && len == KD_KEX_MAX_LEN && cycles > rx_busy_max) rx_busy_max = cycles;
    end else begin
      if (writes_seen != 0) fail($sformatf("refused receive job wrote %0d rows", writes_seen));
    end
  endtask

  function automatic int cur_rows_of(int len);
    return (len + 3) / 4;
  endfunction

  // a receive job stopped at a given cycle, after the tag passed or before
  task automatic stop_receive(int len, int stop_at, int stop_hold);
    byte unsigned key_bytes[32];
    byte unsigned aad[12];
    byte unsigned data[256];
    byte unsigned tag_bytes[16];
    logic [63:0] seq = {$urandom, $urandom};
    logic [1:0] result;
    logic [127:0] out;
    int cycles;
    aad[0] = 8'h5A;
    aad[1] = 8'h00;
    aad[2] = 8'(len >> 8);
    aad[3] = 8'(len);
    for (int i = 0; i < 8; i++) aad[4+i] = seq[63-8*i-:8];
    for (int i = 0; i < len; i++) data[i] = $urandom;
    key_to_bytes(key_rx, key_bytes);
    kd_kex_ref_seal(key_bytes, id_rx, seq, aad, len, data, tag_bytes);
    for (int i = 0; i < len; i++) set_slot_byte(1, 2, i, data[i]);
    run_job(KD_KEX_JOB_RX, 1'b1, 2, len, 8'h5A, seq, bytes_to_block(tag_bytes), stop_at, stop_hold,
            result, out, cycles);
    if (cycles >= 0) begin
      results_seen[result]++;
      if (result != KD_KEX_RES_OK) fail("receive job before its stop point failed");
    end
  endtask

  int lengths[$] = '{1, 15, 16, 17, 255, 256};

  initial begin
    int len;
    int stops_hit;
    logic [63:0] repeat_seq;
    for (int dir = 0; dir < 2; dir++)
    for (int row = 0; row < KD_KEX_ROWS; row++) begin
      ram[dir][row] = $urandom;
      double_row[dir][row] = 1'b0;
    end
    stops_hit = 0;
    repeat (3) @(negedge pclk);
    presetn  = 1'b1;
    next_seq = {1'b0, $urandom, $urandom_range(32'h7FFF_FFFF)};

    // With +KD_REPEAT_SEQ one sequence number is used twice under one key, and the bound checker
    // must stop the run.
    if ($test$plusargs("KD_REPEAT_SEQ")) begin
      install_key(random_key());
      repeat_seq = next_seq;
      message_test(16, V_GOOD, -1, 0);
      next_seq = repeat_seq;
      message_test(16, V_GOOD, -1, 0);
      $display("KD-FAIL tb_kex_eng: a repeated sequence number passed");
      $finish;
    end

    // every length of the list with every variant, then random ones, first with the port always
    // granted and then with random stalls
    for (int mode = 0; mode < 2; mode++) begin
      gnt_always = mode == 0;
      for (int n = 0; n < MESSAGES; n++) begin
        if (n % 4 == 0) install_key(random_key());
        len = n < lengths.size() * 2 ? lengths[n%lengths.size()] : $urandom_range(1, 256);
        message_test(len, n < lengths.size() ? V_GOOD : $urandom_range(VARIANTS - 1), -1, 0);
      end
    end

    // 256-byte messages with APB and the framer taking every cycle they can
    gnt_always = 1'b0;
    gnt_busy_port = 1'b1;
    for (int n = 0; n < 4; n++) message_test(KD_KEX_MAX_LEN, V_GOOD, -1, 0);
    gnt_busy_port = 1'b0;

    // Stops at random points of transmit, receive and hash key jobs, among them the done cycle.
    // The bound checker asserts that every working register is zero afterwards.
    gnt_always = 1'b1;
    install_key(random_key());
    for (int n = 0; n < STOPS; n++) begin
      int full_cycles;
      logic [1:0] result;
      logic [127:0] out;
      len = n % 2 ? 256 : $urandom_range(1, 256);
      gnt_always = n % 3 != 2;
      case (n % 3)
        0: message_test(len, V_GOOD, $urandom_range(1, 330), $urandom_range(1, 4));
        1: stop_receive(len, $urandom_range(1, 700), $urandom_range(1, 4));
        default: begin
          run_job(KD_KEX_JOB_HKEY, 1'b1, 0, 0, 8'h00, 64'd0, '0, -1, 0, result, out, full_cycles);
          run_job(KD_KEX_JOB_HKEY, 1'b1, 0, 0, 8'h00, 64'd0, '0, $urandom_range(1, full_cycles - 1),
                  $urandom_range(1, 4), result, out, full_cycles);
        end
      endcase
      stops_hit += last_stopped;
      // the next job after a stop must run normally
      message_test($urandom_range(1, 256), V_GOOD, -1, 0);
    end

    // stop exactly in the done cycle of a transmit job
    gnt_always = 1'b1;
    begin
      logic [1:0] result;
      logic [127:0] out;
      int full_cycles;
      run_job(KD_KEX_JOB_TX, 1'b0, 1, 64, 8'h01, next_seq, '0, -1, 0, result, out, full_cycles);
      next_seq = next_seq + 1;
      run_job(KD_KEX_JOB_TX, 1'b0, 1, 64, 8'h01, next_seq, '0, full_cycles - 1, 2, result, out,
              full_cycles);
      next_seq = next_seq + 1;
      if (full_cycles >= 0) fail("transmit job stopped in its done cycle still finished");
    end
    stops_hit += last_stopped;
    message_test(256, V_GOOD, -1, 0);

    // a lower sequence number under a new key is allowed, because the key changes the IV
    install_key(random_key());
    next_seq = 64'd1;
    message_test(16, V_GOOD, -1, 0);

    $display("stopped jobs: %0d", stops_hit);
    if (stops_hit < STOPS / 2) fail("too few jobs were stopped");
    $display("cycles: transmit 256 bytes %0d, receive 256 bytes %0d, hash key %0d", tx_cycles_max,
             rx_cycles_max, hkey_cycles);
    $display("results: ok %0d, tag %0d, ecc %0d, replay %0d", results_seen[KD_KEX_RES_OK],
             results_seen[KD_KEX_RES_TAG], results_seen[KD_KEX_RES_ECC],
             results_seen[KD_KEX_RES_REPLAY]);
    if (tx_cycles_max == 0 || rx_cycles_max == 0) fail("no 256-byte job measured");
    if (tx_cycles_max > CYCLE_LIMIT || rx_cycles_max > CYCLE_LIMIT)
      fail($sformatf("a 256-byte job took more than %0d cycles", CYCLE_LIMIT));
    $display("cycles with a busy port: transmit 256 bytes %0d, receive 256 bytes %0d", tx_busy_max,
             rx_busy_max);
    if (tx_busy_max == 0 || rx_busy_max == 0) fail("no 256-byte job measured with a busy port");
    if (tx_busy_max > BUSY_CYCLE_LIMIT || rx_busy_max > BUSY_CYCLE_LIMIT)
      fail($sformatf("a 256-byte job with a busy port took more than %0d cycles", BUSY_CYCLE_LIMIT
           ));
    for (int r = 0; r < 4; r++)
    if (results_seen[r] == 0) fail($sformatf("result %0d never seen", r));
    if (errors == 0) $display("KD-PASS tb_kex_eng");
    else $display("KD-FAIL tb_kex_eng: %0d errors", errors);
    $finish;
  end

endmodule
