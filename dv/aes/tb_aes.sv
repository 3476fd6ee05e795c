// kd_aes with kd_ghs driven as the transmitter, checked against the C model
`timescale 1ns / 1ps

module tb_aes;
  import kd_model_pkg::*;

  `undef KD_FRAME_VH
  `undef KD_SEC_VH
  `include "kd_frame.vh"
  `include "kd_sec.vh"

  localparam LANES = KD_AES_LANES;
  localparam HIST = 64;
  localparam SMF_BYTES = KD_SMF_FRAMES * KD_ROWS * KD_PAY_ROW_BYTES;
  localparam SMF_WORDS = KD_SMF_FRAMES * KD_FRAME_WORDS;
  localparam END_WORD = (KD_SMF_FRAMES - 1) * KD_FRAME_WORDS + 3 * KD_ROW_WORDS + KD_PAY_LAST_WORD;
  localparam HASH_LIMIT = 80;
  localparam TAGS = 13;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  logic                      zeroize = 1'b0;
  logic                      key_ld = 1'b0;
  logic                      key_ld_slot = 1'b0;
  logic [      KD_KEY_W-1:0] key_ld_key = '0;
  logic                      aes_busy;
  logic [      KD_SLOTS-1:0] aes_slot_ready;
  logic [         LANES-1:0] blk_valid = '0;
  logic [LANES*KD_BLK_W-1:0] blk_ctr = '0;
  logic [         LANES-1:0] blk_slot = '0;
  logic [         LANES-1:0] ks_valid;
  logic [LANES*KD_BLK_W-1:0] ks;
  logic                      hkey_valid;
  logic                      hkey_slot;
  logic [      KD_BLK_W-1:0] hkey;
  logic [      KD_SLOTS-1:0] ghs_slot_ready;
  logic                      in_valid = 1'b0;
  logic [     KD_WIDX_W-1:0] in_widx = '0;
  logic [     KD_WORD_W-1:0] in_data = '0;
  logic                      in_start = 1'b0;
  logic                      in_end = 1'b0;
  logic                      in_abort = 1'b0;
  logic                      in_slot = 1'b0;
  logic                      aad_valid = 1'b0;
  logic [      KD_BLK_W-1:0] aad_data = '0;
  logic                      hash_valid;
  logic [      KD_BLK_W-1:0] hash;

  always #1.0 clk = ~clk;

  kd_aes u_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld),
      .key_ld_slot(key_ld_slot),
      .key_ld_key (key_ld_key),
      .busy       (aes_busy),
      .slot_ready (aes_slot_ready),
      .blk_valid  (blk_valid),
      .blk_ctr    (blk_ctr),
      .blk_slot   (blk_slot),
      .ks_valid   (ks_valid),
      .ks         (ks),
      .hkey_valid (hkey_valid),
      .hkey_slot  (hkey_slot),
      .hkey       (hkey)
  );

  kd_ghs u_ghs (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .hkey_valid(hkey_valid),
      .hkey_slot (hkey_slot),
      .hkey      (hkey),
      .slot_ready(ghs_slot_ready),
      .in_valid  (in_valid),
      .in_widx   (in_widx),
      .in_data   (in_data),
      .in_start  (in_start),
      .in_end    (in_end),
      .in_abort  (in_abort),
      .in_slot   (in_slot),
      .aad_valid (aad_valid),
      .aad_data  (aad_data),
      .hash_valid(hash_valid),
      .hash      (hash)
  );

  // the testbench is the transmitter, so its counter blocks must never repeat
  kd_aes_norepeat_sva #(
      .LANES(LANES)
  ) u_norepeat (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .key_ld     (key_ld),
      .key_ld_slot(key_ld_slot),
      .blk_valid  (blk_valid),
      .blk_ctr    (blk_ctr),
      .blk_slot   (blk_slot)
  );

  // test state
  int errors = 0;
  longint cycle = 0;
  byte unsigned slot_key[KD_SLOTS][];
  int hkey_seen[KD_SLOTS];
  longint last_hkey_cycle = -1;
  longint zeroize_seen_cycle = -1;
  bit ready_reported = 1'b0;

  // AES scoreboard of what entered each cycle and must leave LAT cycles later
  bit sb_valid[HIST][LANES];
  bit sb_slot[HIST][LANES];
  bit [KD_BLK_W-1:0] sb_expect[HIST][LANES];
  longint blocks_checked = 0;
  longint blocks_dropped = 0;

  // one SMF as sent, with what the model expects of it
  class smf_ctx;
    int index;
    int slot;
    int unsigned aid;
    longint unsigned ctr;
    byte unsigned plain[];
    byte unsigned cipher[];
    byte unsigned aad[];
    byte unsigned tag[];
    int aad_at[KD_AAD_BLOCKS];
    int aad_sent;
    int ghs_words;
    int ct_errors;
    byte unsigned ks_fifo[$];
    bit [KD_BLK_W-1:0] j0_ks;
    bit j0_seen;
    bit hash_expected;
    bit hash_seen;
    longint end_cycle;
  endclass

  // words waiting LAT cycles for their keystream
  typedef struct {
    bit valid;
    smf_ctx ctx;
    int frame;
    int widx;
    bit [KD_WORD_W-1:0] data;
    int blocks;
    int j0_lane;
    bit abort;
  } word_t;
  word_t tx_word[HIST];
  smf_ctx hash_wait[$];
  int smf_count = 0;
  int worst_hash_delay = 0;
  int tags_checked = 0;

  function automatic bit [KD_BLK_W-1:0] aes_block(byte unsigned key[], bit [KD_BLK_W-1:0] blk);
    byte unsigned in_bytes [] = new[16];
    byte unsigned out_bytes[] = new[16];
    for (int i = 0; i < 16; i++) in_bytes[i] = blk[127-8*i-:8];
    kd_m_aes256_block(key, in_bytes, out_bytes);
    for (int i = 0; i < 16; i++) aes_block[127-8*i-:8] = out_bytes[i];
  endfunction

  function automatic bit [KD_KEY_W-1:0] key_bits(byte unsigned key[]);
    for (int i = 0; i < 32; i++) key_bits[255-8*i-:8] = key[i];
  endfunction

  function automatic bit [KD_BLK_W-1:0] counter_block(int unsigned aid, longint unsigned ctr,
                                                      int unsigned value);
    counter_block = {aid, ctr, value};
  endfunction

  // one clock, recording what enters and checking what leaves
  task automatic tick();
    int slot_hist;
    int out_hist;
    for (int lane = 0; lane < LANES; lane++) begin
      bit slot = blk_slot[lane];
      sb_valid[cycle%HIST][lane] = blk_valid[lane] && aes_slot_ready[slot];
      sb_slot[cycle%HIST][lane]  = slot;
      if (sb_valid[cycle%HIST][lane]) begin
        sb_expect[cycle%HIST][lane] = aes_block(slot_key[slot], blk_ctr[lane*KD_BLK_W+:KD_BLK_W]);
      end
    end

    // a zeroize or a load of the slot drops every block still inside
    for (longint back = 0; back < KD_AES_LAT; back++) begin
      if (cycle - back >= 0) begin
        slot_hist = (cycle - back) % HIST;
        for (int lane = 0; lane < LANES; lane++) begin
          if (sb_valid[slot_hist][lane] && (zeroize || !rst_n ||
              (key_ld && key_ld_slot == sb_slot[slot_hist][lane]))) begin
            sb_valid[slot_hist][lane] = 1'b0;
            blocks_dropped++;
          end
        end
      end
    end

    if (zeroize) zeroize_seen_cycle = cycle;
    @(posedge clk);
    @(negedge clk);
    cycle++;

    if (cycle >= KD_AES_LAT) begin
      out_hist = (cycle - KD_AES_LAT) % HIST;
      for (int lane = 0; lane < LANES; lane++) begin
        if (ks_valid[lane] !== sb_valid[out_hist][lane]) begin
          $error("cycle %0d lane %0d: ks_valid %b, expected %b", cycle, lane, ks_valid[lane],
                 sb_valid[out_hist][lane]);
          errors++;
        end else if (ks_valid[lane]) begin
          blocks_checked++;
          if (ks[lane*KD_BLK_W+:KD_BLK_W] !== sb_expect[out_hist][lane]) begin
            $error("cycle %0d lane %0d: keystream %h, expected %h", cycle, lane,
                   ks[lane*KD_BLK_W+:KD_BLK_W], sb_expect[out_hist][lane]);
            errors++;
          end
        end else if (ks[lane*KD_BLK_W+:KD_BLK_W] !== '0) begin
          $error("cycle %0d lane %0d: keystream not zero without ks_valid", cycle, lane);
          errors++;
        end
      end
    end

    if (hkey_valid) begin
      if (hkey !== aes_block(slot_key[hkey_slot], '0)) begin
        $error("hash key of slot %0d: %h, expected %h", hkey_slot, hkey, aes_block(
               slot_key[hkey_slot], '0));
        errors++;
      end
      hkey_seen[hkey_slot]++;
      last_hkey_cycle = cycle;
    end else if (hkey !== '0) begin
      $error("hash key bus not zero without hkey_valid");
      errors++;
    end

    // the oldest SMF past its last word owns the hash
    if (hash_valid) begin
      if (hash_wait.size() == 0) begin
        $error("cycle %0d: hash_valid with no SMF waiting", cycle);
        errors++;
      end else begin
        smf_ctx ctx = hash_wait.pop_front();
        bit [KD_BLK_W-1:0] want;
        for (int i = 0; i < 16; i++) want[127-8*i-:8] = ctx.tag[i];
        ctx.hash_seen = 1'b1;
        if (!ctx.hash_expected) begin
          $error("SMF %0d: hash_valid for an SMF that must give none", ctx.index);
          errors++;
        end else if (!ctx.j0_seen || (hash ^ ctx.j0_ks) !== want) begin
          $error("SMF %0d: tag %h, expected %h", ctx.index, hash ^ ctx.j0_ks, want);
          errors++;
        end else begin
          tags_checked++;
        end
        if (cycle - ctx.end_cycle > worst_hash_delay) worst_hash_delay = cycle - ctx.end_cycle;
        if (cycle - ctx.end_cycle > HASH_LIMIT) begin
          $error("SMF %0d: hash %0d cycles after in_end", ctx.index, cycle - ctx.end_cycle);
          errors++;
        end
      end
    end

    // an SMF whose hash is overdue, or that must give none, leaves the queue
    while (hash_wait.size() != 0 && cycle - hash_wait[0].end_cycle > HASH_LIMIT) begin
      smf_ctx ctx = hash_wait.pop_front();
      if (ctx.hash_expected) begin
        $error("SMF %0d: no hash within %0d cycles of in_end", ctx.index, HASH_LIMIT);
        errors++;
      end
    end
  endtask

  function automatic bit hkey_seen_after_zeroize();
    return last_hkey_cycle > zeroize_seen_cycle;
  endfunction

  task automatic idle_inputs();
    blk_valid = '0;
    in_valid  = 1'b0;
    in_start  = 1'b0;
    in_end    = 1'b0;
    in_abort  = 1'b0;
    aad_valid = 1'b0;
    key_ld    = 1'b0;
    zeroize   = 1'b0;
  endtask

  task automatic load_key(int slot);
    slot_key[slot] = new[32];
    foreach (slot_key[slot][i]) slot_key[slot][i] = $urandom();
    idle_inputs();
    key_ld      = 1'b1;
    key_ld_slot = slot;
    key_ld_key  = key_bits(slot_key[slot]);
    tick();
    key_ld = 1'b0;
  endtask

  task automatic wait_ready(int slot);
    int waited = 0;
    int aes_waited = -1;
    while (!(aes_slot_ready[slot] && ghs_slot_ready[slot])) begin
      if (aes_slot_ready[slot] && aes_waited < 0) aes_waited = waited;
      tick();
      waited++;
      if (waited > 2000) begin
        $error("slot %0d not ready after %0d cycles", slot, waited);
        errors++;
        return;
      end
    end
    if (!ready_reported) begin
      $display("slot %0d: cipher ready %0d cycles after the load, hash powers %0d", slot,
               aes_waited + 1, waited + 1);
      ready_reported = 1'b1;
    end
  endtask

  // random blocks on random lanes and slots, with an optional reload of one slot
  task automatic random_blocks(int cycles, int load_at = -1, int load_slot = 0);
    idle_inputs();
    for (int n = 0; n < cycles; n++) begin
      key_ld = 1'b0;
      if (n == load_at) begin
        slot_key[load_slot] = new[32];
        foreach (slot_key[load_slot][i]) slot_key[load_slot][i] = $urandom();
        key_ld = 1'b1;
        key_ld_slot = load_slot;
        key_ld_key = key_bits(slot_key[load_slot]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        blk_valid[lane] = ($urandom_range(99) < 70);
        blk_slot[lane] = $urandom_range(1);
        blk_ctr[lane*KD_BLK_W+:KD_BLK_W] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      tick();
    end
    blk_valid = '0;
    key_ld = 1'b0;
  endtask

  // reset under random traffic, and a key load in the first cycle after it ends
  task automatic reset_in_traffic();
    idle_inputs();
    for (int n = 0; n < 300; n++) begin
      rst_n  = !(n >= 100 && n < 104);
      key_ld = 1'b0;
      if (n == 104) begin
        slot_key[0] = new[32];
        foreach (slot_key[0][i]) slot_key[0][i] = $urandom();
        key_ld = 1'b1;
        key_ld_slot = 1'b0;
        key_ld_key = key_bits(slot_key[0]);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        blk_valid[lane] = ($urandom_range(99) < 70);
        blk_slot[lane] = $urandom_range(1);
        blk_ctr[lane*KD_BLK_W+:KD_BLK_W] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
      tick();
      if (n >= 100 && n <= 104 && (aes_slot_ready !== '0 || ghs_slot_ready !== '0 ||
                                   ks_valid !== '0 || hkey_valid || hash_valid)) begin
        $error("outputs not quiet in or right after reset");
        errors++;
      end
    end
    idle_inputs();
  endtask

  // first and last payload byte of row word r, in row bytes
  function automatic void payload_span(int ridx, output int first, output int last);
    first = (40 * ridx < KD_PAY_FIRST_BYTE) ? KD_PAY_FIRST_BYTE : 40 * ridx;
    last  = (40 * ridx + 39 < KD_PAY_FIRST_BYTE + KD_PAY_ROW_BYTES - 1) ? 40 * ridx + 39 :
        KD_PAY_FIRST_BYTE + KD_PAY_ROW_BYTES - 1;
  endfunction

  function automatic smf_ctx new_smf(int slot);
    smf_ctx ctx = new();
    ctx.index = smf_count++;
    ctx.slot  = slot;
    ctx.aid   = $urandom();
    ctx.ctr   = {$urandom(), $urandom()};
    ctx.plain = new[SMF_BYTES];
    ctx.aad   = new[KD_AAD_BYTES];
    ctx.tag   = new[16];
    foreach (ctx.plain[i]) ctx.plain[i] = $urandom();
    foreach (ctx.aad[i]) ctx.aad[i] = $urandom();
    ctx.cipher = new[SMF_BYTES] (ctx.plain);
    kd_m_gcm_smf(slot_key[slot], ctx.aid, ctx.ctr, ctx.aad, ctx.cipher, ctx.tag, 0);

    // AAD spread over the SMF, the first with the start word, the last with the end word
    ctx.aad_at[0] = 0;
    for (int i = 1; i < KD_AAD_BLOCKS - 1; i++) begin
      ctx.aad_at[i] = ctx.aad_at[i-1] + 1 + $urandom_range(500);
    end
    ctx.aad_at[KD_AAD_BLOCKS-1] = END_WORD;
    // an SMF that starts on an empty slot gets neither keystream nor hash
    ctx.hash_expected = aes_slot_ready[slot] && ghs_slot_ready[slot];
    return ctx;
  endfunction

  // the word issued LAT cycles ago meets its keystream and goes to GHASH
  task automatic take_keystream();
    int hist = (cycle - KD_AES_LAT) % HIST;
    word_t word;
    smf_ctx ctx;
    int row;
    int ridx;
    int first;
    int last;
    bit [KD_WORD_W-1:0] cipher;

    in_valid  = 1'b0;
    in_start  = 1'b0;
    in_end    = 1'b0;
    in_abort  = 1'b0;
    aad_valid = 1'b0;
    if (cycle < KD_AES_LAT) return;
    word = tx_word[hist];
    tx_word[hist].valid = 1'b0;
    tx_word[hist].abort = 1'b0;
    in_abort = word.abort;
    if (!word.valid) return;
    ctx = word.ctx;

    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < word.blocks) begin
        for (int i = 0; i < 16; i++) ctx.ks_fifo.push_back(ks[lane*KD_BLK_W+127-8*i-:8]);
      end else if (lane == word.j0_lane) begin
        ctx.j0_ks   = ks[lane*KD_BLK_W+:KD_BLK_W];
        ctx.j0_seen = 1'b1;
      end
    end

    // keystream of a zeroized SMF is checked absent by the scoreboard, not used here
    row = word.widx / KD_ROW_WORDS;
    ridx = word.widx % KD_ROW_WORDS;
    cipher = word.data;
    if (ridx <= KD_PAY_LAST_WORD) begin
      payload_span(ridx, first, last);
      for (int p = first; p <= last; p++) begin
        int offset = word.frame * KD_ROWS * KD_PAY_ROW_BYTES + row * KD_PAY_ROW_BYTES + p -
            KD_PAY_FIRST_BYTE;
        byte unsigned ct = word.data[KD_WORD_W-1-8*(p-40*ridx)-:8] ^ ctx.ks_fifo.pop_front();
        cipher[KD_WORD_W-1-8*(p-40*ridx)-:8] = ct;
        if (ct !== ctx.cipher[offset] && ctx.hash_expected) begin
          if (ctx.ct_errors < 5) begin
            $error("SMF %0d frame %0d word %0d byte %0d: ciphertext %02x, expected %02x",
                   ctx.index, word.frame, word.widx, p - 40 * ridx, ct, ctx.cipher[offset]);
          end
          ctx.ct_errors++;
          errors++;
        end
      end
    end

    in_valid = 1'b1;
    in_widx  = word.widx;
    in_data  = cipher;
    in_slot  = ctx.slot;
    in_start = (word.frame == 0 && word.widx == 0);
    in_end   = (word.frame * KD_FRAME_WORDS + word.widx == END_WORD);
    if (in_end) begin
      ctx.end_cycle = cycle;
      hash_wait.push_back(ctx);
    end
    if (ctx.aad_sent < KD_AAD_BLOCKS && ctx.aad_at[ctx.aad_sent] == ctx.ghs_words) begin
      aad_valid = 1'b1;
      for (int i = 0; i < 16; i++) begin
        aad_data[127-8*i-:8] = (16 * ctx.aad_sent + i < KD_AAD_BYTES) ?
            ctx.aad[16*ctx.aad_sent+i] : 8'h00;
      end
      ctx.aad_sent++;
    end
    ctx.ghs_words++;
  endtask

  // SMFs back to back as the transmitter sends them, in the key slots of slot_seq.
  // Each event is given as an SMF number and a word count within it, or -1 for none.
  // An abort drops the rest of that SMF, a zeroize (a reset with by_reset) ends the
  // stream, and a load puts a new key into load_slot.
  task automatic run_stream(int slot_seq[], int valid_pct, int abort_smf, int abort_word,
                            int zero_smf, int zero_word, int load_smf, int load_word, int load_slot,
                            bit by_reset = 1'b0);
    int reset_left = 0;
    smf_ctx ctx;
    smf_ctx live[$];
    int smf = 0;
    int sent = 0;
    int drained = 0;
    bit j0_done = 1'b0;
    bit stopped = 1'b0;
    longint zeroize_cycle = -1;

    ctx = new_smf(slot_seq[0]);
    live.push_back(ctx);
    idle_inputs();
    while (!stopped || drained < KD_AES_LAT + HASH_LIMIT) begin
      word_t word;
      int frame;
      int widx;
      int row;
      int ridx;
      int lane = 0;

      take_keystream();
      blk_valid = '0;
      key_ld = 1'b0;
      zeroize = 1'b0;
      rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      word.valid = 1'b0;
      word.abort = 1'b0;

      if (!stopped && $urandom_range(99) < valid_pct) begin
        frame = sent / KD_FRAME_WORDS;
        widx = sent % KD_FRAME_WORDS;
        row = widx / KD_ROW_WORDS;
        ridx = widx % KD_ROW_WORDS;
        word.valid = 1'b1;
        word.ctx = ctx;
        word.frame = frame;
        word.widx = widx;
        word.j0_lane = -1;
        for (int i = 0; i < KD_WORD_BYTES; i++) begin
          int p = 40 * ridx + i;
          if (p >= KD_PAY_FIRST_BYTE && p < KD_PAY_FIRST_BYTE + KD_PAY_ROW_BYTES) begin
            word.data[KD_WORD_W-1-8*i-:8] = ctx.plain[frame*KD_ROWS*KD_PAY_ROW_BYTES +
                                                      row*KD_PAY_ROW_BYTES + p - KD_PAY_FIRST_BYTE];
          end else begin
            word.data[KD_WORD_W-1-8*i-:8] = $urandom();
          end
        end

        // counter blocks of the payload blocks that start in this word
        for (int j = 0; j < KD_BLK_PER_ROW; j++) begin
          int start = KD_PAY_FIRST_BYTE + 16 * j;
          if (start >= 40 * ridx && start < 40 * ridx + 40) begin
            blk_valid[lane] = 1'b1;
            blk_slot[lane] = ctx.slot;
            blk_ctr[lane*KD_BLK_W+:KD_BLK_W] =
                counter_block(ctx.aid, ctx.ctr,
                              KD_CTR_FIRST + KD_BLK_PER_FRAME * frame + KD_BLK_PER_ROW * row + j);
            lane++;
          end
        end
        word.blocks = lane;

        // J0 in the highest spare lane of the first word that has one
        if (!j0_done && lane < LANES) begin
          blk_valid[LANES-1] = 1'b1;
          blk_slot[LANES-1] = ctx.slot;
          blk_ctr[(LANES-1)*KD_BLK_W+:KD_BLK_W] = counter_block(ctx.aid, ctx.ctr, KD_CTR_J0);
          word.j0_lane = LANES - 1;
          j0_done = 1'b1;
        end
        sent++;

        if (smf == zero_smf && sent == zero_word) begin
          if (by_reset) begin
            rst_n = 1'b0;
            reset_left = 3;
          end else begin
            zeroize = 1'b1;
          end
          zeroize_cycle = cycle;
          foreach (live[i]) live[i].hash_expected = 1'b0;
          foreach (hash_wait[i]) hash_wait[i].hash_expected = 1'b0;
          stopped = 1'b1;
        end
        if (smf == load_smf && sent == load_word) begin
          slot_key[load_slot] = new[32];
          foreach (slot_key[load_slot][i]) slot_key[load_slot][i] = $urandom();
          key_ld = 1'b1;
          key_ld_slot = load_slot;
          key_ld_key = key_bits(slot_key[load_slot]);
          foreach (live[i]) if (live[i].slot == load_slot) live[i].hash_expected = 1'b0;
          foreach (hash_wait[i])
          if (hash_wait[i].slot == load_slot) hash_wait[i].hash_expected = 1'b0;
        end

        // next SMF after the last word, or at once after an abort
        if (sent == SMF_WORDS || (smf == abort_smf && sent == abort_word)) begin
          if (sent != SMF_WORDS) begin
            word.abort = 1'b1;
            ctx.hash_expected = 1'b0;
          end
          smf++;
          sent = 0;
          j0_done = 1'b0;
          if (smf < slot_seq.size() && !stopped) begin
            ctx = new_smf(slot_seq[smf]);
            live.push_back(ctx);
          end else begin
            stopped = 1'b1;
          end
        end
      end else if (stopped) begin
        drained++;
      end
      tx_word[cycle%HIST] = word;
      tick();

      if (zeroize_cycle >= 0 && cycle > zeroize_cycle) begin
        if (aes_slot_ready !== '0 || ghs_slot_ready !== '0) begin
          $error("slot_ready %b/%b after zeroize", aes_slot_ready, ghs_slot_ready);
          errors++;
        end
      end
    end
    idle_inputs();

    foreach (live[i]) begin
      $display(
          "SMF %0d slot %0d valid %0d%%: ciphertext errors %0d, tag %s", live[i].index,
          live[i].slot, valid_pct, live[i].ct_errors,
          live[i].hash_expected ? (live[i].hash_seen ? "checked" : "missing") : (live[i].hash_seen ? "unexpected" : "none, as expected"));
      if (live[i].hash_expected && !live[i].hash_seen) begin
        $error("SMF %0d: no hash", live[i].index);
        errors++;
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int s = 0; s < KD_SLOTS; s++) slot_key[s] = new[32];
    idle_inputs();
    repeat (5) tick();
    rst_n = 1'b1;
    repeat (2) tick();

    // keys and hash keys of both slots
    load_key(0);
    wait_ready(0);
    load_key(1);
    wait_ready(1);
    if (hkey_seen[0] != 1 || hkey_seen[1] != 1) begin
      $error("hash keys seen %0d and %0d, expected one each", hkey_seen[0], hkey_seen[1]);
      errors++;
    end

    // single blocks on every lane, both slots, then a reload under traffic
    random_blocks(3000);
    random_blocks(1500, 700, 0);
    wait_ready(0);

    // back to back at full rate, switching slots at SMF boundaries
    run_stream('{0, 1, 1, 0}, 100, -1, -1, -1, -1, -1, -1, 0);

    // gapped, with slot 1 reloaded while slot 0 carries traffic
    run_stream('{0, 0}, 82, -1, -1, -1, -1, 0, 2000, 1);
    wait_ready(1);
    run_stream('{1, 0}, 82, -1, -1, -1, -1, -1, -1, 0);

    // abort in mid-SMF, the next SMF follows at once
    run_stream('{0, 1}, 90, 0, 3000, -1, -1, -1, -1, 0);

    // reload of the slot in use in mid-SMF, after which it gets no keystream and no hash
    run_stream('{0}, 100, -1, -1, -1, -1, 0, 3000, 0);
    wait_ready(0);

    // a reload whose hash key arrives while the SMF merges, so no hash
    run_stream('{0}, 100, -1, -1, -1, -1, 0, 6475, 0);
    wait_ready(0);

    // zeroize while the previous SMF merges its hash
    run_stream('{0, 1}, 100, -1, -1, 1, 15, -1, -1, 0);
    load_key(0);
    wait_ready(0);
    load_key(1);
    wait_ready(1);

    // zeroize in mid-SMF, an SMF on the empty slot, reload, clean SMF
    run_stream('{1}, 100, -1, -1, 0, 2500, -1, -1, 0);
    run_stream('{1}, 100, -1, -1, -1, -1, -1, -1, 0);
    load_key(1);
    repeat (100) tick();
    load_key(1);
    repeat (60) tick();
    load_key(0);
    wait_ready(0);
    wait_ready(1);
    run_stream('{1, 0}, 100, -1, -1, -1, -1, -1, -1, 0);
    random_blocks(500);

    // datapath reset in mid-SMF, then in random traffic with a load right after it
    run_stream('{0}, 100, -1, -1, 0, 4000, -1, -1, 0, 1'b1);
    reset_in_traffic();
    wait_ready(0);

    // loads back to back, the second waiting for the first and a third replacing it
    load_key(0);
    load_key(1);
    repeat (3) tick();
    load_key(1);
    wait_ready(0);
    wait_ready(1);

    // a new load in the cycle where a held one would start replaces it
    load_key(0);
    load_key(1);
    while (u_aes.u_keys.aes_key_expanding) tick();
    load_key(1);
    wait_ready(0);
    wait_ready(1);
    repeat (1000) tick();

    // zeroize in the cycle where the hash key leaves the last round
    load_key(0);
    while (u_aes.aes_out_hash == '0) tick();
    zeroize = 1'b1;
    tick();
    zeroize = 1'b0;
    repeat (1000) tick();
    if (aes_slot_ready !== '0 || ghs_slot_ready !== '0 || hkey_seen_after_zeroize()) begin
      $error("a hash key left across a zeroize");
      errors++;
    end
    load_key(0);
    wait_ready(0);
    load_key(1);
    wait_ready(1);
    run_stream('{0, 1}, 82, -1, -1, -1, -1, -1, -1, 0);

    $display("blocks checked %0d, dropped %0d, tags checked %0d, worst hash delay %0d cycles",
             blocks_checked, blocks_dropped, tags_checked, worst_hash_delay);
    if (tags_checked != TAGS) begin
      $error("%0d tags checked, expected %0d", tags_checked, TAGS);
      errors++;
    end
    if (errors == 0) begin
      $display("KD-PASS tb_aes seed %0d", seed);
    end else begin
      $display("KD-FAIL tb_aes: %0d errors", errors);
    end
    $finish;
  end

endmodule
