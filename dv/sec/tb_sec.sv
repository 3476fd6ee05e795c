// Association testbench: kd_sec_tx into kd_sec_rx through a channel that can replay, duplicate and forge
`ifdef KD_SEC_REAL_ENGINES
`define KD_TB_AES kd_aes
`define KD_TB_GHS kd_ghs
`else
`define KD_TB_AES tb_sec_aes
`define KD_TB_GHS tb_sec_ghs
`endif

module tb_sec;
  import kd_model_pkg::*;

  localparam int LAT = 16;
  localparam int SMF_WORDS = 16 * 408;
  localparam int PAY_BYTES = 243712;
  localparam int SB_W = 70;
  localparam int SB_WIDX = 1;
  localparam int SB_MFAS = 10;
  localparam int SB_INF = 26;
  localparam int SB_INM = 27;
  localparam int SB_LALIGN = 28;
  localparam int SB_BREAK = 29;
  localparam int SB_BAD = 30;

  // verdict codes as logged by the testbench
  typedef enum int {
    V_PASS,
    V_MISMATCH,
    V_REPLAY,
    V_NOKEY,
    V_LOST
  } verdict_e;

  logic clk = 0;
  logic rst_n = 1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  always #1 clk = ~clk;

  // configuration and commands
  logic cfg_secure = 1;
  logic [31:0] cfg_aid = 32'h4b1d_0a7e;
  logic cfg_tx_slot = 0;
  logic cfg_ais_on_fail = 1;
  logic [3:0] cfg_mismatch_limit = 4'd3;
  logic inj_tag = 0;
  logic key_ld_tx = 0;
  logic key_ld_rx = 0;
  logic key_ld_slot = 0;
  logic [255:0] key_ld_key = '0;
  logic [63:0] key_ld_ctr = '0;
  logic zeroize = 0;
  logic tx_inj_single = 0;
  logic tx_inj_double = 0;
  logic rx_inj_single = 0;
  logic rx_inj_double = 0;

  // transmit side
  logic tx_in_valid = 0;
  logic [319:0] tx_in_data;
  logic [SB_W-1:0] tx_in_sb;
  logic tx_out_valid;
  logic [319:0] tx_out_data;
  logic [SB_W-1:0] tx_out_sb;
  logic [1:0] tx_aes_ready, tx_ghs_ready;
  logic [2:0] tx_blk_valid, tx_blk_slot, tx_ks_valid;
  logic [383:0] tx_blk_ctr, tx_ks;
  logic tx_busy, tx_hkey_valid, tx_hkey_slot;
  logic [127:0] tx_hkey;
  logic tx_gin_valid, tx_gin_start, tx_gin_end, tx_gin_abort, tx_gin_slot;
  logic [8:0] tx_gin_widx;
  logic [319:0] tx_gin_data;
  logic tx_aad_valid, tx_hash_valid;
  logic [127:0] tx_aad_data, tx_hash;
  logic tx_slot_active;
  logic [1:0] tx_slot_in_use;
  logic [63:0] tx_ctr0, tx_ctr1;
  logic tx_ev_smf, tx_ev_break;
  logic tx_ev_ecc_corr, tx_ev_ecc_uncorr;

  // receive side
  logic rx_in_valid = 0;
  logic [319:0] rx_in_data;
  logic [SB_W-1:0] rx_in_sb;
  logic rx_out_valid;
  logic [319:0] rx_out_data;
  logic [SB_W-1:0] rx_out_sb;
  logic rx_ais_req;
  logic [1:0] rx_aes_ready, rx_ghs_ready;
  logic [2:0] rx_blk_valid, rx_blk_slot, rx_ks_valid;
  logic [383:0] rx_blk_ctr, rx_ks;
  logic rx_busy, rx_hkey_valid, rx_hkey_slot;
  logic [127:0] rx_hkey;
  logic rx_gin_valid, rx_gin_start, rx_gin_end, rx_gin_abort, rx_gin_slot;
  logic [8:0] rx_gin_widx;
  logic [319:0] rx_gin_data;
  logic rx_aad_valid, rx_hash_valid;
  logic [127:0] rx_aad_data, rx_hash;
  logic [1:0] rx_state;
  logic rx_slot_active;
  logic [63:0] rx_floor0, rx_floor1;
  logic ev_pass, ev_mismatch, ev_replay, ev_nokey, ev_lost;
  logic rx_ev_ecc_corr, rx_ev_ecc_uncorr;

  kd_sec_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_secure    (cfg_secure),
      .cfg_aid       (cfg_aid),
      .cfg_slot      (cfg_tx_slot),
      .inj_tag       (inj_tag),
      .inj_ecc_single(tx_inj_single),
      .inj_ecc_double(tx_inj_double),
      .key_ld        (key_ld_tx),
      .key_ld_slot   (key_ld_slot),
      .key_ld_ctr    (key_ld_ctr),
      .zeroize       (zeroize),
      .in_valid      (tx_in_valid),
      .in_data       (tx_in_data),
      .in_sb         (tx_in_sb),
      .out_valid     (tx_out_valid),
      .out_data      (tx_out_data),
      .out_sb        (tx_out_sb),
      .slot_ready    (tx_aes_ready & tx_ghs_ready),
      .aes_blk_valid (tx_blk_valid),
      .aes_blk_ctr   (tx_blk_ctr),
      .aes_blk_slot  (tx_blk_slot),
      .aes_ks_valid  (tx_ks_valid),
      .aes_ks        (tx_ks),
      .ghs_in_valid  (tx_gin_valid),
      .ghs_in_widx   (tx_gin_widx),
      .ghs_in_data   (tx_gin_data),
      .ghs_in_start  (tx_gin_start),
      .ghs_in_end    (tx_gin_end),
      .ghs_in_abort  (tx_gin_abort),
      .ghs_in_slot   (tx_gin_slot),
      .ghs_aad_valid (tx_aad_valid),
      .ghs_aad_data  (tx_aad_data),
      .ghs_hash_valid(tx_hash_valid),
      .ghs_hash      (tx_hash),
      .slot_active   (tx_slot_active),
      .slot_in_use   (tx_slot_in_use),
      .ctr0          (tx_ctr0),
      .ctr1          (tx_ctr1),
      .ev_smf        (tx_ev_smf),
      .ev_break      (tx_ev_break),
      .ev_ecc_corr   (tx_ev_ecc_corr),
      .ev_ecc_uncorr (tx_ev_ecc_uncorr)
  );

  `KD_TB_AES u_tx_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld_tx),
      .key_ld_slot(key_ld_slot),
      .key_ld_key (key_ld_key),
      .busy       (tx_busy),
      .slot_ready (tx_aes_ready),
      .blk_valid  (tx_blk_valid),
      .blk_ctr    (tx_blk_ctr),
      .blk_slot   (tx_blk_slot),
      .ks_valid   (tx_ks_valid),
      .ks         (tx_ks),
      .hkey_valid (tx_hkey_valid),
      .hkey_slot  (tx_hkey_slot),
      .hkey       (tx_hkey)
  );

  `KD_TB_GHS u_tx_ghs (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .hkey_valid(tx_hkey_valid),
      .hkey_slot (tx_hkey_slot),
      .hkey      (tx_hkey),
      .slot_ready(tx_ghs_ready),
      .in_valid  (tx_gin_valid),
      .in_widx   (tx_gin_widx),
      .in_data   (tx_gin_data),
      .in_start  (tx_gin_start),
      .in_end    (tx_gin_end),
      .in_abort  (tx_gin_abort),
      .in_slot   (tx_gin_slot),
      .aad_valid (tx_aad_valid),
      .aad_data  (tx_aad_data),
      .hash_valid(tx_hash_valid),
      .hash      (tx_hash)
  );

  kd_sec_rx u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_secure        (cfg_secure),
      .cfg_aid           (cfg_aid),
      .cfg_ais_on_fail   (cfg_ais_on_fail),
      .cfg_mismatch_limit(cfg_mismatch_limit),
      .key_ld            (key_ld_rx),
      .key_ld_slot       (key_ld_slot),
      .key_ld_floor      (key_ld_ctr),
      .zeroize           (zeroize),
      .inj_ecc_single    (rx_inj_single),
      .inj_ecc_double    (rx_inj_double),
      .in_valid          (rx_in_valid),
      .in_data           (rx_in_data),
      .in_sb             (rx_in_sb),
      .out_valid         (rx_out_valid),
      .out_data          (rx_out_data),
      .out_sb            (rx_out_sb),
      .ais_req           (rx_ais_req),
      .slot_ready        (rx_aes_ready & rx_ghs_ready),
      .aes_blk_valid     (rx_blk_valid),
      .aes_blk_ctr       (rx_blk_ctr),
      .aes_blk_slot      (rx_blk_slot),
      .aes_ks_valid      (rx_ks_valid),
      .aes_ks            (rx_ks),
      .ghs_in_valid      (rx_gin_valid),
      .ghs_in_widx       (rx_gin_widx),
      .ghs_in_data       (rx_gin_data),
      .ghs_in_start      (rx_gin_start),
      .ghs_in_end        (rx_gin_end),
      .ghs_in_abort      (rx_gin_abort),
      .ghs_in_slot       (rx_gin_slot),
      .ghs_aad_valid     (rx_aad_valid),
      .ghs_aad_data      (rx_aad_data),
      .ghs_hash_valid    (rx_hash_valid),
      .ghs_hash          (rx_hash),
      .state             (rx_state),
      .slot_active       (rx_slot_active),
      .floor0            (rx_floor0),
      .floor1            (rx_floor1),
      .ev_pass           (ev_pass),
      .ev_mismatch       (ev_mismatch),
      .ev_replay         (ev_replay),
      .ev_nokey          (ev_nokey),
      .ev_lost           (ev_lost),
      .ev_ecc_corr       (rx_ev_ecc_corr),
      .ev_ecc_uncorr     (rx_ev_ecc_uncorr)
  );

  `KD_TB_AES u_rx_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld_rx),
      .key_ld_slot(key_ld_slot),
      .key_ld_key (key_ld_key),
      .busy       (rx_busy),
      .slot_ready (rx_aes_ready),
      .blk_valid  (rx_blk_valid),
      .blk_ctr    (rx_blk_ctr),
      .blk_slot   (rx_blk_slot),
      .ks_valid   (rx_ks_valid),
      .ks         (rx_ks),
      .hkey_valid (rx_hkey_valid),
      .hkey_slot  (rx_hkey_slot),
      .hkey       (rx_hkey)
  );

  `KD_TB_GHS u_rx_ghs (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .hkey_valid(rx_hkey_valid),
      .hkey_slot (rx_hkey_slot),
      .hkey      (rx_hkey),
      .slot_ready(rx_ghs_ready),
      .in_valid  (rx_gin_valid),
      .in_widx   (rx_gin_widx),
      .in_data   (rx_gin_data),
      .in_start  (rx_gin_start),
      .in_end    (rx_gin_end),
      .in_abort  (rx_gin_abort),
      .in_slot   (rx_gin_slot),
      .aad_valid (rx_aad_valid),
      .aad_data  (rx_aad_data),
      .hash_valid(rx_hash_valid),
      .hash      (rx_hash)
  );

  // ---------------------------------------------------------------
  // helpers

  int errors = 0;
  bit debug = 0;
  initial debug = $test$plusargs("DEBUG");
  string test_name;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  function automatic bit is_payload(int widx, int b);
    int rw = widx % 102;
    if (rw == 0) return b >= 16;
    if (rw <= 94) return 1;
    if (rw == 95) return b < 24;
    return 0;
  endfunction

  // security overhead byte index of word byte b, or -1
  function automatic int soh_index(int widx, int b);
    if (widx == 102 && b < 2) return b;
    if (widx == 204 && b >= 12 && b < 14) return b - 10;
    if (widx == 306 && b >= 8 && b < 14) return b - 4;
    return -1;
  endfunction

  function automatic byte unsigned wbyte(logic [319:0] d, int b);
    return d[319-8*b-:8];
  endfunction

  // ODU bytes that LCK or AIS replace, as in the register map's frame table
  function automatic bit is_odu(int widx, int b);
    if (widx == 0) return b >= 14;
    if (widx % 102 == 0) return 1;
    return is_payload(widx, b);
  endfunction

  function automatic bit is_fec_area(int widx, int b);
    int rw = widx % 102;
    return rw > 95 || (rw == 95 && b >= 24);
  endfunction

  // Expected byte of a word that left a delay buffer uncorrectable: the
  // filler in the ODU bytes, the frame overhead in word 0, -1 where the
  // word is left as read.
  function automatic int ecc_byte(int widx, int b, int mfas, byte unsigned filler);
    if (is_odu(widx, b)) return filler;
    if (widx == 0 && b < 6) return b < 3 ? 8'hF6 : 8'h28;
    if (widx == 0 && b == 6) return mfas;
    if (widx == 0) return 0;
    return -1;
  endfunction

  // ---------------------------------------------------------------
  // delay buffer error insertion at a chosen word, and the events it raises

  // kind 0 inserts a single error, 1 a double, 2 asserts both lines at once
  typedef struct {
    int frame;
    int word;
    int kind;
  } inj_t;
  inj_t tx_inj_q[$];
  inj_t rx_inj_q[$];
  int tx_ecc_corr = 0;
  int tx_ecc_uncorr = 0;
  int rx_ecc_corr = 0;
  int rx_ecc_uncorr = 0;
  logic tx_ecc_q = 0;
  logic rx_ecc_q = 0;

  // the pulse goes with the word before the target, so the target is the next valid word written
  function automatic bit inj_before(inj_t t, int frame, int w);
    return t.word == 0 ? (frame == t.frame - 1 && w == 407) : (frame == t.frame && w == t.word - 1);
  endfunction

  always @(posedge clk)
  if (rst_n) begin
    tx_ecc_corr += tx_ev_ecc_corr;
    tx_ecc_uncorr += tx_ev_ecc_uncorr;
    rx_ecc_corr += rx_ev_ecc_corr;
    rx_ecc_uncorr += rx_ev_ecc_uncorr;
  end

  // Two flipped bits in the sideband group of one word, forced on the
  // buffer's write port for the single cycle that writes the word. The
  // register map gives no way to reach that group.
  localparam logic [437:0] SB_UPSET = 438'b11 << 361;
  inj_t tx_sb_q[$];
  inj_t rx_sb_q[$];
  event tx_sb_hit;
  event rx_sb_hit;

  initial
    forever begin
      logic [437:0] v;
      @(tx_sb_hit);
      @(negedge clk);
      v = u_tx.u_dly.u_ram.wr_data;
      force u_tx.u_dly.u_ram.wr_data = v ^ SB_UPSET;
      @(negedge clk);
      release u_tx.u_dly.u_ram.wr_data;
    end

  initial
    forever begin
      logic [437:0] v;
      @(rx_sb_hit);
      @(negedge clk);
      v = u_rx.u_dly.u_ram.wr_data;
      force u_rx.u_dly.u_ram.wr_data = v ^ SB_UPSET;
      @(negedge clk);
      release u_rx.u_dly.u_ram.wr_data;
    end

  // uncorrectable flag of the word now at each output
  always @(posedge clk) begin
    tx_ecc_q <= tx_ev_ecc_uncorr;
    rx_ecc_q <= rx_ev_ecc_uncorr;
  end

  task automatic expect_ecc(int tx_corr, int tx_uncorr, int rx_corr, int rx_uncorr);
    if (tx_ecc_corr != tx_corr || tx_ecc_uncorr != tx_uncorr || rx_ecc_corr != rx_corr ||
        rx_ecc_uncorr != rx_uncorr)
      fail($sformatf("ECC events tx %0d/%0d rx %0d/%0d, expected tx %0d/%0d rx %0d/%0d", tx_ecc_corr,
                     tx_ecc_uncorr, rx_ecc_corr, rx_ecc_uncorr, tx_corr, tx_uncorr, rx_corr, rx_uncorr));
  endtask

  // AAD position of word byte b within its frame, or -1
  function automatic int aad_index(int widx, int b);
    case (widx)
      0: if (b == 14 || b == 15) return b - 14;
      102: if (b == 14 || b == 15) return b - 12;
      204: begin
        if (b == 9 || b == 10) return b - 5;
        if (b == 14 || b == 15) return b - 8;
      end
      306: if (b == 14 || b == 15) return b - 6;
      default: ;
    endcase
    return -1;
  endfunction

  // ---------------------------------------------------------------
  // keys as the testbench loaded them

  logic [255:0] tx_key[2];
  logic [255:0] rx_key[2];
  longint unsigned exp_ctr[2];

  task automatic load_key(bit tx, bit slot, logic [255:0] key, longint unsigned ctr);
    @(negedge clk);
    key_ld_slot = slot;
    key_ld_key = key;
    key_ld_ctr = ctr;
    if (tx) begin
      key_ld_tx = 1;
      tx_key[slot] = key;
      exp_ctr[slot] = ctr;
    end else begin
      key_ld_rx = 1;
      rx_key[slot] = key;
    end
    @(negedge clk);
    key_ld_tx = 0;
    key_ld_rx = 0;
  endtask

  // a receive key load in a cycle with no word at the receiver input
  task automatic load_rx_in_gap(bit slot, logic [255:0] key, longint unsigned ctr);
    @(negedge clk);
    rx_hold = 1;
    load_key(0, slot, key, ctr);
    rx_hold = 0;
  endtask

  // ---------------------------------------------------------------
  // slot readiness as the controllers and the status see it

  // A slot drops its ready only in the cycle after a load of that slot or a zeroize.
  logic [1:0] tx_ready_q;
  logic [1:0] rx_ready_q;
  logic [1:0] tx_drop_ok;
  logic [1:0] rx_drop_ok;
  wire  [1:0] tx_ready = tx_aes_ready & tx_ghs_ready;
  wire  [1:0] rx_ready = rx_aes_ready & rx_ghs_ready;

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst_n && tx_ready_q[s] && !tx_ready[s] && !tx_drop_ok[s])
        fail($sformatf("tx slot %0d dropped its ready with no load or zeroize", s));
      if (rst_n && rx_ready_q[s] && !rx_ready[s] && !rx_drop_ok[s])
        fail($sformatf("rx slot %0d dropped its ready with no load or zeroize", s));
      tx_drop_ok[s] <= zeroize || (key_ld_tx && key_ld_slot == s);
      rx_drop_ok[s] <= zeroize || (key_ld_rx && key_ld_slot == s);
    end
    tx_ready_q <= rst_n ? tx_ready : 2'b00;
    rx_ready_q <= rst_n ? rx_ready : 2'b00;
  end

`ifdef KD_SEC_REAL_ENGINES
  // When a slot turns ready, its GHASH table must start with H = E(K, 0) of
  // the key last loaded into it, followed by H^2 to H^16.
  localparam int POWERS = 28;
  localparam int SMALL_POWERS = 16;

  function automatic logic [127:0] gf_mul(logic [127:0] x, logic [127:0] y);
    logic [127:0] z = '0;
    logic [127:0] v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? ((v >> 1) ^ {8'hE1, 120'd0}) : (v >> 1);
    end
    return z;
  endfunction

  function automatic logic [127:0] hash_key(logic [255:0] k);
    byte unsigned kb[] = new[32];
    byte unsigned ib[] = new[16];
    byte unsigned ob[] = new[16];
    logic [127:0] h;
    for (int i = 0; i < 32; i++) kb[i] = k[255-8*i-:8];
    for (int i = 0; i < 16; i++) ib[i] = 0;
    kd_m_aes256_block(kb, ib, ob);
    for (int i = 0; i < 16; i++) h[127-8*i-:8] = ob[i];
    return h;
  endfunction

  logic [127:0] tx_h_want[2];
  logic [127:0] rx_h_want[2];
  always @(posedge clk) begin
    if (key_ld_tx) tx_h_want[key_ld_slot] <= hash_key(key_ld_key);
    if (key_ld_rx) rx_h_want[key_ld_slot] <= hash_key(key_ld_key);
  end

  task automatic check_powers(string dir, int s, logic [127:0] h, logic [28*256-1:0] table_bits);
    logic [127:0] want = h;
    for (int i = 0; i < SMALL_POWERS; i++) begin
      if (table_bits[(s*POWERS+i)*128+:128] !== want) begin
        fail($sformatf("%s slot %0d ready with H^%0d %032h, expected %032h", dir, s, i + 1,
                       table_bits[(s*POWERS+i)*128+:128], want));
        return;
      end
      want = gf_mul(want, h);
    end
  endtask

  always @(posedge clk)
  if (rst_n)
    for (int s = 0; s < 2; s++) begin
      if (tx_ready[s] && !tx_ready_q[s]) check_powers("tx", s, tx_h_want[s], u_tx_ghs.u_pow.powers);
      if (rx_ready[s] && !rx_ready_q[s]) check_powers("rx", s, rx_h_want[s], u_rx_ghs.u_pow.powers);
    end
`endif

  task automatic pulse_zeroize();
    @(negedge clk);
    zeroize = 1;
    @(negedge clk);
    zeroize = 0;
  endtask

  // ---------------------------------------------------------------
  // client source: frames with random payload, breaks on request

  int src_pct = 82;
  int frames_to_send = 0;
  int src_frame = 0;
  int src_word = 0;
  bit src_running = 0;
  int break_at_frame = -1;
  int break_at_word = 0;
  // client MFAS jump at word 0 of a frame, which breaks the SMF from there
  int jump_at_frame = -1;
  int jump_by = 0;
  bit in_break = 0;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  typedef struct {
    logic [319:0] data;
    logic [SB_W-1:0] sb;
    longint unsigned t;
  } word_t;
  word_t txin_q[$];

  task automatic source_word(int frame, int w, output logic [319:0] d, output logic [SB_W-1:0] sb);
    for (int i = 0; i < 10; i++) d[319-32*i-:32] = $urandom;
    if (w == 0) begin
      d[319-:48] = 48'hF6F6F6_282828;
      d[319-48-:8] = frame[7:0];
    end
    if (frame == break_at_frame && w == break_at_word) in_break = 1;
    if (in_break && w == 0 && frame[3:0] == 0 && frame != break_at_frame) in_break = 0;
    if (in_break) begin
      for (int b = 0; b < 40; b++) begin
        int rw = w % 102;
        if ((rw == 0 && (w != 0 || b >= 14)) || is_payload(w, b)) d[319-8*b-:8] = 8'hFF;
      end
    end
    sb = '0;
    sb[0] = w == 0;
    sb[SB_WIDX+:9] = w[8:0];
    sb[SB_MFAS+:8] = frame[7:0];
    sb[SB_BREAK] = in_break;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      tx_in_valid = 0;
      tx_inj_single = 0;
      tx_inj_double = 0;
      if (rst_n && src_running && frames_to_send > 0 && ($urandom_range(99) < src_pct)) begin
        logic [319:0] d;
        logic [SB_W-1:0] sb;
        if (src_frame == jump_at_frame && src_word == 0) begin
          src_frame += jump_by;
          break_at_frame = src_frame;
          break_at_word = 0;
          jump_at_frame = -1;
        end
        source_word(src_frame, src_word, d, sb);
        tx_in_valid = 1;
        tx_in_data = d;
        tx_in_sb = sb;
        tx_inj_single = 0;
        tx_inj_double = 0;
        if (tx_inj_q.size() != 0 && inj_before(tx_inj_q[0], src_frame, src_word)) begin
          tx_inj_single = tx_inj_q[0].kind != 1;
          tx_inj_double = tx_inj_q[0].kind != 0;
          void'(tx_inj_q.pop_front());
        end
        if (tx_sb_q.size() != 0 && tx_sb_q[0].frame == src_frame && tx_sb_q[0].word == src_word) begin
          ->tx_sb_hit;
          void'(tx_sb_q.pop_front());
        end
        txin_q.push_back('{d, sb, cycle});
        src_word++;
        if (src_word == 408) begin
          src_word = 0;
          src_frame++;
          frames_to_send--;
        end
      end
    end
  end

  // ---------------------------------------------------------------
  // transmit monitor: model ciphertext and tags, headers, LCK

  typedef struct {
    logic [319:0] line;
    logic [319:0] plain;
    logic [SB_W-1:0] sb;
    int smf;
  } item_t;
  item_t chan_q[$];

  int tx_smf = -1;
  int tx_lat_max = 0;
  bit txm_announced;
  bit txm_next_valid;
  bit txm_next_slot;
  longint unsigned txm_next_ctr;
  bit txm_slot;
  longint unsigned txm_ctr;
  byte unsigned txm_plain[] = new[PAY_BYTES];
  byte unsigned txm_line[] = new[PAY_BYTES];
  bit txm_brk[] = new[PAY_BYTES];
  byte unsigned txm_aad[] = new[170];
  int txm_pos;
  byte unsigned txm_soh[16][10];
  logic [127:0] txm_exp_tag;
  bit txm_exp_tag_valid = 0;
  bit txm_ecc_hit = 0;
  int tx_encrypted = 0;
  int tx_lck = 0;
  int tx_inj_count = 0;
  int tx_spoiled = 0;
  longint unsigned tx_hdr_log[$];

  task automatic tx_smf_close();
    byte unsigned key[] = new[32];
    byte unsigned data[] = new[PAY_BYTES];
    byte unsigned tag[] = new[16];
    int bad_ct = 0;
    int plain_leak = 0;
    int lck_bytes = 0;
    txm_exp_tag_valid = 0;
    if (txm_announced) begin
      for (int i = 0; i < 32; i++) key[i] = tx_key[txm_slot][255-8*i-:8];
      data = txm_plain;
      for (int i = 0; i < 10; i++) txm_aad[160+i] = 0;
      txm_aad[160] = {4'h1, 3'b000, txm_slot};
      for (int i = 0; i < 8; i++) txm_aad[161+i] = txm_ctr[63-8*i-:8];
      kd_m_gcm_smf(key, cfg_aid, txm_ctr, txm_aad, data, tag, 0);
    end

    // An SMF that left wholly as ciphertext passes every byte test below, and one array
    // compare finds it for a fraction of the byte loop.
    if (!(txm_announced && txm_line == data))
    for (int i = 0; i < PAY_BYTES; i++) begin
      bit is_ct = txm_announced && txm_line[i] == data[i];
      if (!is_ct) bad_ct++;
      if (!is_ct && bad_ct < 12 && txm_announced && debug) $display("dbg SMF %0d pay %0d (frame %0d row %0d rowbyte %0d) line %02h model %02h plain %02h", tx_smf, i, i/15232, (i%15232)/3808, 16+(i%3808), txm_line[i], data[i], txm_plain[i]);
      if (txm_line[i] == 8'h55) lck_bytes++;
      else if (!is_ct && !(txm_brk[i] && txm_line[i] == txm_plain[i])) plain_leak++;
    end
    if (plain_leak != 0)
      fail($sformatf("tx SMF %0d: %0d payload bytes neither ciphertext, LCK nor AIS", tx_smf, plain_leak));
    if (txm_announced && bad_ct == 0 && !txm_ecc_hit) begin
      tx_encrypted++;
      txm_exp_tag_valid = 1;
      for (int i = 0; i < 16; i++) txm_exp_tag[127-8*i-:8] = tag[i];
    end else if (txm_announced) begin
      tx_spoiled++;
    end else begin
      tx_lck++;
    end
  endtask

  // tag of the SMF before, in frames 0 and 1 of this one
  task automatic tx_check_tag();
    logic [127:0] got;
    logic [127:0] want;
    for (int i = 0; i < 10; i++) got[127-8*i-:8] = txm_soh[0][i];
    for (int i = 0; i < 6; i++) got[47-8*i-:8] = txm_soh[1][i];
    want = txm_exp_tag_valid ? txm_exp_tag : 128'h0;
    if (txm_exp_tag_valid && inj_pending_tx) begin
      want[0] = ~want[0];
      inj_pending_tx = 0;
      tx_inj_count++;
    end
    if (got !== want) fail($sformatf("tx SMF %0d: tag %032h, model %032h", tx_smf, got, want));
    for (int i = 6; i < 10; i++)
    if (txm_soh[1][i] != 0) fail($sformatf("tx SMF %0d: frame 1 overhead byte %0d not zero", tx_smf, i));
  endtask
  bit inj_pending_tx = 0;

  // header copies for the next SMF, checked against the expected counters
  task automatic tx_check_header();
    byte unsigned a[10];
    byte unsigned b[10];
    longint unsigned c = 0;
    a = txm_soh[14];
    b = txm_soh[15];
    txm_next_valid = 0;
    if (a != b) fail($sformatf("tx SMF %0d: header copies differ", tx_smf));
    if (a[0] == 0) begin
      for (int i = 0; i < 10; i++) if (a[i] != 0) fail($sformatf("tx SMF %0d: empty header not zero", tx_smf));
      return;
    end
    if (a[0][7:1] != 7'b0001_000 || a[9] != 0) fail($sformatf("tx SMF %0d: header byte 0 %02h", tx_smf, a[0]));
    for (int i = 0; i < 8; i++) c = {c[55:0], a[1+i]};
    if (c != exp_ctr[a[0][0]])
      fail($sformatf("tx SMF %0d: header counter %0d for slot %0d, expected %0d", tx_smf, c, a[0][0],
                     exp_ctr[a[0][0]]));
    exp_ctr[a[0][0]] = c + 1;
    txm_next_valid = 1;
    txm_next_slot = a[0][0];
    txm_next_ctr = c;
    tx_hdr_log.push_back({a[0][0], c[62:0]});
  endtask

  // secure mode in the cycle a word was at the transmit output stage
  logic tx_secure_q = 1;
  always @(posedge clk) tx_secure_q <= cfg_secure;

  always @(posedge clk) begin
    if (inj_tag) inj_pending_tx <= 1;
    if (rst_n && tx_out_valid) begin
      word_t src;
      int w, f;
      if (txin_q.size() == 0) begin
        fail("tx output word with no input word");
      end else begin
        src = txin_q.pop_front();
        if (cycle - src.t > tx_lat_max) tx_lat_max = cycle - src.t;
        if (tx_out_sb !== src.sb && !(tx_ecc_q && tx_out_sb === (src.sb | {40'hFF_FFFF_FFFF, 30'h0})))
          fail("tx sideband changed");
        w = tx_out_sb[SB_WIDX+:9];
        f = tx_out_sb[SB_MFAS+:4];
        if (w == 0 && f == 0) begin
          if (tx_smf >= 0) tx_smf_close();
          tx_smf++;
          txm_announced = txm_next_valid && cfg_secure;
          txm_slot = txm_next_slot;
          txm_ctr = txm_next_ctr;
          txm_next_valid = 0;
          txm_pos = 0;
          txm_ecc_hit = 0;
          for (int i = 0; i < 16; i++) for (int j = 0; j < 10; j++) txm_soh[i][j] = 0;
        end
        // any uncorrectable word costs its SMF the tag, even one outside the payload
        if (tx_ecc_q) txm_ecc_hit = 1;

        // Rows 1 to 94 of a frame carry payload alone, with no overhead, AAD or LCK byte,
        // so they skip the lookups of the byte loop below.
        if (!tx_ecc_q && w % 102 >= 1 && w % 102 <= 94) begin
          automatic bit brk = src.sb[SB_BREAK] || !tx_secure_q;
          for (int b = 0; b < 40; b++) begin
            if (txm_pos < PAY_BYTES) begin
              txm_plain[txm_pos] = src.data[319-8*b-:8];
              txm_line[txm_pos] = tx_out_data[319-8*b-:8];
              txm_brk[txm_pos] = brk;
            end
            txm_pos++;
          end
        end else
        for (int b = 0; b < 40; b++) begin
          automatic int s = soh_index(w, b);
          automatic int a = aad_index(w, b);
          if (s >= 0) txm_soh[f][s] = wbyte(tx_out_data, b);
          else if (tx_ecc_q) begin
            automatic int e = ecc_byte(w, b, src.sb[SB_MFAS+:8], 8'h55);
            if (e >= 0 && wbyte(tx_out_data, b) != e)
              fail($sformatf("tx word %0d byte %0d: %02h after an uncorrectable error, expected %02h", w, b,
                             wbyte(tx_out_data, b), e));
          end else if (!is_payload(w, b) && !(wbyte(tx_out_data, b) == wbyte(src.data, b) ||
                   (wbyte(tx_out_data, b) == 8'h55 && w % 102 == 0 && (w >= 102 || b >= 14))))
            fail($sformatf("tx word %0d byte %0d overhead changed", w, b));
          if (a >= 0) txm_aad[10*f+a] = wbyte(src.data, b);
          if (is_payload(w, b)) begin
            if (txm_pos < PAY_BYTES) begin
              txm_plain[txm_pos] = wbyte(src.data, b);
              txm_line[txm_pos] = wbyte(tx_out_data, b);
              txm_brk[txm_pos] = src.sb[SB_BREAK] || !tx_secure_q;
            end
            txm_pos++;
          end
        end
        // ODU overhead of rows 2 to 4 goes to LCK with the payload of its word
        if (w == 102 || w == 204 || w == 306) begin
          automatic bit lck_word = 1;
          automatic bit plain_in = 0;
          for (int b = 16; b < 40; b++) begin
            if (wbyte(tx_out_data, b) != 8'h55) lck_word = 0;
            if (wbyte(src.data, b) != 8'h55) plain_in = 1;
          end
          if (lck_word && plain_in)
            for (int b = 0; b < 14; b++)
              if (soh_index(w, b) < 0 && wbyte(tx_out_data, b) != 8'h55)
                fail($sformatf("tx word %0d byte %0d kept its overhead under LCK", w, b));
        end
        if (tx_smf >= 0 && w == 306 && f == 1) tx_check_tag();
        if (tx_smf >= 0 && w == 306 && f == 15) tx_check_header();
        chan_q.push_back('{tx_out_data, src.data, tx_out_sb, tx_smf});
      end
    end
  end

  // ---------------------------------------------------------------
  // channel and receive feeder, one SMF at a time

  typedef enum int {
    CH_PASS,
    CH_DUP,
    CH_REPLAY,
    CH_DROP
  } chan_act_e;

  int rx_pct = 92;
  item_t smf_store[int][$];
  item_t feed_q[$];
  int fed_smf = 0;
  chan_act_e chan_act[int];
  // SMFs whose words 402 to 406 of frame 15 are cut, with word 407 marked as a realignment
  bit cut_tail[int];
  int replay_src[int];
  longint unsigned forge_ctr[int];
  bit forge_slot[int];
  int flag_hdr[int];
  int loss_at[int];
  int loss_len = 200;
  bit realign_at[int];
  item_t rxin_q[$];

  task automatic forge(ref item_t it, input longint unsigned c, input bit slot);
    int w = it.sb[SB_WIDX+:9];
    byte unsigned h[10];
    h[0] = {4'h1, 3'b000, slot};
    for (int i = 0; i < 8; i++) h[1+i] = c[63-8*i-:8];
    h[9] = 0;
    for (int b = 0; b < 40; b++) begin
      int s = soh_index(w, b);
      if (s >= 0) it.line[319-8*b-:8] = h[s];
    end
  endtask

  // collect one whole SMF from the channel, then queue what the channel does with it
  initial begin
    forever begin
      @(posedge clk);
      if (chan_q.size() >= SMF_WORDS) begin
        item_t smf[$];
        smf.delete();
        for (int i = 0; i < SMF_WORDS; i++) smf.push_back(chan_q.pop_front());
        smf_store[fed_smf] = smf;
        // a replay resends two recorded SMFs, so the first carries the header of the second
        if (chan_act.exists(fed_smf) && chan_act[fed_smf] == CH_REPLAY)
          for (int r = 0; r < 2; r++)
          foreach (smf_store[replay_src[fed_smf]+r][i]) feed_q.push_back(smf_store[replay_src[fed_smf]+r][i]);
        if (!(chan_act.exists(fed_smf) && chan_act[fed_smf] == CH_DROP)) begin
          foreach (smf[i]) begin
            automatic item_t it = smf[i];
            automatic int f = it.sb[SB_MFAS+:4];
            automatic int w = it.sb[SB_WIDX+:9];
            if (forge_ctr.exists(fed_smf) && (f == 14 || f == 15)) forge(it, forge_ctr[fed_smf], forge_slot[fed_smf]);
            if (cut_tail.exists(fed_smf) && f == 15 && w >= 402 && w <= 406) continue;
            if (cut_tail.exists(fed_smf) && f == 15 && w == 407) it.sb[SB_BREAK] = 1;
            feed_q.push_back(it);
          end
        end
        if (chan_act.exists(fed_smf) && chan_act[fed_smf] == CH_DUP) foreach (smf[i]) feed_q.push_back(smf[i]);
        fed_smf++;
      end
    end
  end

  // words fed back to back around a realignment at the end of an SMF
  function automatic bit realign_near(item_t it);
    int f = it.sb[SB_MFAS+:4];
    int w = it.sb[SB_WIDX+:9];
    return (realign_at.exists(it.smf) && f == 15 && w >= 400) ||
        (realign_at.exists(it.smf - 1) && f == 0 && w < 4);
  endfunction

  int feed_count = 0;
  bit rx_hold = 0;
  initial begin
    forever begin
      @(negedge clk);
      rx_in_valid = 0;
      rx_inj_single = 0;
      rx_inj_double = 0;
      // a realignment right after the last payload word drops words 402-406 and breaks word 407
      while (feed_q.size() != 0 && realign_at.exists(feed_q[0].smf) &&
             feed_q[0].sb[SB_MFAS+:4] == 15 && feed_q[0].sb[SB_WIDX+:9] inside {[402 : 406]}) begin
        void'(feed_q.pop_front());
        feed_count++;
      end
      if (!rx_hold && feed_q.size() != 0 && ($urandom_range(99) < rx_pct || realign_near(feed_q[0]))) begin
        automatic item_t it = feed_q.pop_front();
        automatic logic [SB_W-1:0] sb = it.sb;
        automatic int f = sb[SB_MFAS+:4];
        automatic int w = sb[SB_WIDX+:9];
        sb[SB_BREAK] = cut_tail.exists(it.smf) && f == 15 && w == 407;
        sb[SB_INF] = 1;
        sb[SB_INM] = 1;
        sb[SB_LALIGN] = 1;
        if (flag_hdr.exists(it.smf) && (f == 14 || f == 15) && (flag_hdr[it.smf] & (1 << (f - 14))) && w == 306)
          sb[SB_BAD+39-8] = 1;
        if (loss_at.exists(feed_count / SMF_WORDS) && feed_count % SMF_WORDS >= loss_at[feed_count / SMF_WORDS] &&
            feed_count % SMF_WORDS < loss_at[feed_count / SMF_WORDS] + loss_len)
          sb[SB_INF] = 0;
        if (realign_at.exists(it.smf) && f == 15 && w == 407) sb[SB_BREAK] = 1;
        it.sb = sb;
        if (rx_inj_q.size() != 0 && inj_before(rx_inj_q[0], 16 * it.smf + f, w)) begin
          rx_inj_single = rx_inj_q[0].kind != 1;
          rx_inj_double = rx_inj_q[0].kind != 0;
          void'(rx_inj_q.pop_front());
        end
        if (rx_sb_q.size() != 0 && rx_sb_q[0].frame == 16 * it.smf + f && rx_sb_q[0].word == w) begin
          ->rx_sb_hit;
          void'(rx_sb_q.pop_front());
        end
        rx_in_valid = 1;
        rx_in_data = it.line;
        rx_in_sb = sb;
        rxin_q.push_back(it);
        feed_count++;
      end
    end
  end

  // ---------------------------------------------------------------
  // receive monitor: plaintext on passing SMFs, as received otherwise

  typedef struct {
    int src_smf;
    bit matched;
    bit as_received;
    bit complete;
    bit key_event;
  } rx_rec_t;
  rx_rec_t rx_cur;
  rx_rec_t rx_done;
  // whether each complete source SMF left as received
  bit rx_left_clear[int];
  bit rx_have_cur = 0;
  bit rx_have_done = 0;
  verdict_e verdicts[$];
  int verdict_src[$];
  int ais_words[int];
  int ev_smf_count = 0;
  int ev_break_count = 0;
  bit state_seen[4];

  // Hunt entered again after Sync was reached
  bit sync_seen = 0;
  bit hunt_after_sync = 0;
  always @(posedge clk)
  if (rst_n) begin
    if (rx_state == 2'd1) sync_seen = 1;
    if (sync_seen && rx_state == 2'd0) hunt_after_sync = 1;
  end

  always @(posedge clk)
  if (rst_n) begin
    if (tx_ev_smf) ev_smf_count++;
    if (tx_ev_break) ev_break_count++;
    state_seen[rx_state] = 1;
  end
  int rx_lat_max = 0;
  longint unsigned rx_in_t[$];

  always @(posedge clk) if (rst_n && rx_in_valid) rx_in_t.push_back(cycle);
  always @(posedge clk) if (zeroize || key_ld_rx) rx_cur.key_event <= 1;

  always @(posedge clk) begin
    if (rst_n && rx_out_valid) begin
      item_t it;
      int w, f;
      longint unsigned t0;
      if (rxin_q.size() == 0) begin
        fail("rx output word with no input word");
      end else begin
        it = rxin_q.pop_front();
        t0 = rx_in_t.pop_front();
        if (cycle - t0 > rx_lat_max) rx_lat_max = cycle - t0;
        w = it.sb[SB_WIDX+:9];
        f = it.sb[SB_MFAS+:4];
        if (rx_out_sb !== it.sb && !(rx_ecc_q && rx_out_sb === (it.sb | {40'hFF_FFFF_FFFF, 30'h0})))
          fail("rx sideband changed");
        if (w == 0 && f == 0) begin
          if (rx_have_cur) begin
            rx_done = rx_cur;
            rx_done.complete = 1;
            rx_have_done = 1;
            rx_left_clear[rx_cur.src_smf] = rx_cur.as_received;
          end
          rx_cur = '{it.smf, 1, 1, 0, 0};
          rx_have_cur = 1;
        end
        if (rx_ais_req) ais_words[it.smf]++;

        // Payload-only rows compare as whole words. The two-state copies read an unknown bit
        // as 0, as the byte compare below does.
        if (!rx_ecc_q && w % 102 >= 1 && w % 102 <= 94) begin
          automatic bit [319:0] out_word = rx_out_data;
          automatic bit [319:0] plain_word = it.plain;
          automatic bit [319:0] line_word = it.line;
          if (out_word != plain_word) rx_cur.matched = 0;
          if (out_word != line_word) rx_cur.as_received = 0;
        end else
        for (int b = 0; b < 40; b++) begin
          automatic byte unsigned o = wbyte(rx_out_data, b);
          if (soh_index(w, b) >= 0) begin
            if (o != 0) fail($sformatf("rx word %0d byte %0d: overhead byte %02h not zero", w, b, o));
          end else if (rx_ecc_q) begin
            automatic int e = ecc_byte(w, b, it.sb[SB_MFAS+:8], 8'hFF);
            if (e >= 0 && o != e)
              fail($sformatf("rx word %0d byte %0d: %02h after an uncorrectable error, expected %02h", w, b, o, e));
            if (is_payload(w, b)) begin
              rx_cur.matched = 0;
              rx_cur.as_received = 0;
            end
          end else if (is_payload(w, b)) begin
            if (o != wbyte(it.plain, b)) rx_cur.matched = 0;
            if (o != wbyte(it.line, b)) rx_cur.as_received = 0;
          end else if (o != wbyte(it.line, b)) begin
            fail($sformatf("rx word %0d byte %0d: overhead changed", w, b));
          end
        end
      end
    end
  end

  always @(posedge clk) if (debug && rst_n && rx_in_valid && rx_in_sb[SB_WIDX+:9] == 0 && rx_in_sb[SB_MFAS+:4] == 0)
    $display("dbg %0t rx SMF start, src %0d, state %0d plan has %0d slot %0d ctr %0d replay %0d", $time, rxin_q[$].smf, rx_state,
             u_rx.u_assoc.plan_has, u_rx.u_assoc.plan_slot, u_rx.u_assoc.plan_ctr, u_rx.u_assoc.plan_replay);

  // words of a source SMF that left the receiver under the failure action
  task automatic expect_ais(int smf, int words);
    int got = ais_words.exists(smf) ? ais_words[smf] : 0;
    if (got != words) fail($sformatf("SMF %0d left %0d words under ais_req, expected %0d", smf, got, words));
  endtask

  task automatic log_verdict(verdict_e v);
    verdicts.push_back(v);
    if (debug) $display("dbg %0t verdict %s", $time, v.name());
    verdict_src.push_back(rx_have_done ? rx_done.src_smf : -1);
    if (v == V_PASS && !(rx_have_done && rx_done.matched))
      fail($sformatf("pass verdict %0d but the SMF left without its plaintext", verdicts.size() - 1));
    if ((v == V_REPLAY || (v == V_NOKEY && !rx_done.key_event)) && rx_have_done && !rx_done.as_received)
      fail($sformatf("verdict %s but SMF %0d did not leave as received", v.name(), rx_done.src_smf));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_pass) log_verdict(V_PASS);
      if (ev_mismatch) log_verdict(V_MISMATCH);
      if (ev_replay) log_verdict(V_REPLAY);
      if (ev_nokey) log_verdict(V_NOKEY);
      if (ev_lost) log_verdict(V_LOST);
    end
  end

  // ---------------------------------------------------------------
  // reset in mid-traffic: whatever is in flight is dropped on both sides

  // from the second edge on, since the first one is what applies the reset
  // when the registers start from random values
  always @(posedge clk)
  if (cycle > 0 && !rst_n && (tx_out_valid || rx_out_valid)) fail("valid output while in reset");

  // The source is armed before the release and sends at 100 percent, so
  // the first word meets the first clock edge with rst_n high.
  task automatic reset_both(int cycles, int restart_frames);
    @(negedge clk);
    rst_n = 0;
    src_running = 0;
    frames_to_send = 0;
    src_frame = 0;
    src_word = 0;
    in_break = 0;
    txin_q.delete();
    chan_q.delete();
    feed_q.delete();
    rxin_q.delete();
    rx_in_t.delete();
    tx_smf = -1;
    txm_next_valid = 0;
    txm_exp_tag_valid = 0;
    inj_pending_tx = 0;
    rx_have_cur = 0;
    rx_have_done = 0;
    tx_in_valid = 0;
    rx_in_valid = 0;
    repeat (cycles) @(negedge clk);
    src_pct = 100;
    frames_to_send = restart_frames;
    src_running = 1;
    @(posedge clk);
    rst_n <= 1;
    first_after_reset = 1;
  endtask

  bit first_after_reset = 0;
  always @(posedge clk)
  if (first_after_reset && rst_n) begin
    if (!tx_in_valid) fail("no word in the first cycle after the reset");
    first_after_reset <= 0;
  end

  // ---------------------------------------------------------------
  // test steps

  task automatic run_frames(int n);
    frames_to_send += n;
    src_running = 1;
    wait (frames_to_send == 0);
  endtask

  task automatic drain();
    int guard = 0;
    wait (frames_to_send == 0);
    while ((txin_q.size() != 0 || chan_q.size() >= SMF_WORDS || feed_q.size() != 0 || rxin_q.size() != 0) &&
           guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    repeat (50) @(posedge clk);
  endtask

  function automatic string verdict_text();
    string s = "";
    foreach (verdicts[i]) s = {s, " ", verdicts[i].name()};
    return s;
  endfunction

  task automatic expect_verdicts(verdict_e want[$]);
    if (verdicts.size() != want.size()) begin
      string ws = "";
      foreach (want[i]) ws = {ws, " ", want[i].name()};
      fail($sformatf("verdicts:%s\n  expected:%s", verdict_text(), ws));
    end else begin
      foreach (want[i])
      if (verdicts[i] != want[i])
        fail($sformatf("verdict %0d is %s, expected %s (all:%s)", i, verdicts[i].name(), want[i].name(),
                       verdict_text()));
    end
  endtask

  function automatic logic [255:0] rand_key();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic start_both(bit slot);
    load_key(1, slot, rand_key(), 64'd100);
    load_key(0, slot, tx_key[slot], 64'd0);
    repeat (60) @(posedge clk);
  endtask

  `include "tb_sec_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (5) @(posedge clk);
    run_test(test_name);
    drain();
    $display("tb_sec %s: tx SMFs encrypted %0d, LCK %0d, spoiled %0d; verdicts:%s", test_name, tx_encrypted,
             tx_lck, tx_spoiled, verdict_text());
    $display("tb_sec %s: latency tx %0d cycles, rx %0d cycles (limit %0d)", test_name, tx_lat_max, rx_lat_max,
             LAT + 6);
    if (tx_lat_max > LAT + 6 || rx_lat_max > LAT + 6) fail("latency above KD_AES_LAT + 6");
    if (errors == 0) $display("KD-PASS tb_sec %s", test_name);
    else $display("KD-FAIL tb_sec %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
