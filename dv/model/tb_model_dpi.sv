// Calls every DPI entry of the model once with a known answer
module tb_model_dpi;
  import kd_model_pkg::*;

  int errors = 0;
  byte unsigned key[];
  byte unsigned blk[];
  byte unsigned out[];
  byte unsigned want[];
  byte unsigned mask[];
  byte unsigned cw[];
  byte unsigned orig[];
  byte unsigned row[];
  byte unsigned frame[];
  byte unsigned empty[];
  byte unsigned otu[];
  byte unsigned line[];
  byte unsigned client[];
  shortint unsigned lanes[];
  int result[];
  int info[];
  byte unsigned aad[];
  byte unsigned data[];
  int count;
  int tx;
  int rx;
  int tcm_a;
  int tcm_b;

  function automatic void from_hex(input string text, ref byte unsigned bytes[]);
    bytes = new[text.len() / 2];
    foreach (bytes[i]) bytes[i] = byte'(text.substr(2 * i, 2 * i + 1).atohex());
  endfunction

  function automatic void expect_bytes(input string what, ref byte unsigned got[],
                                       ref byte unsigned expected[]);
    foreach (expected[i]) begin
      if (got[i] !== expected[i]) begin
        $error("%s byte %0d: got %02x, expected %02x", what, i, got[i], expected[i]);
        errors++;
        return;
      end
    end
  endfunction

  function automatic void expect_true(input string what, input bit ok);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endfunction

  initial begin
    out = new[16];
    row = new[4080];
    frame = new[16320];
    empty = new[0];
    result = new[16];
    otu = new[16320];
    line = new[16320];
    client = new[16320];
    lanes = new[8160];
    info = new[KD_RX_INFO_LEN];

    // AES-256, FIPS-197 C.3
    from_hex("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f", key);
    from_hex("00112233445566778899aabbccddeeff", blk);
    from_hex("8ea2b7ca516745bfeafc49904b496089", want);
    kd_m_aes256_block(key, blk, out);
    expect_bytes("aes256", out, want);

    // GHASH of GCM test case 14 is its tag xor E(K, J0)
    from_hex("dc95c078a2408989ad48a21492842087", blk);
    from_hex("cea7403d4d606b6e074ec5d3baf39d18", orig);
    from_hex("d0d1c8a799996bf0265b98b5d48ab919", want);
    from_hex("530f8afbc74536b9a963b4f1c4cb738b", mask);
    foreach (want[i]) want[i] ^= mask[i];
    kd_m_ghash(blk, empty, 0, orig, 16, out);
    expect_bytes("ghash", out, want);

    // one SMF with AID and counter above 2^31 and 2^63, tag from the cryptography package
    from_hex({32{"3c"}}, key);
    aad = new[170];
    foreach (aad[i]) aad[i] = byte'(i);
    data = new[243712];
    kd_m_gcm_smf(key, 32'h89abcdef, 64'hf102030405060708, aad, data, out, 0);
    from_hex("e1a34c629b34c1074460833865a146b5", want);
    expect_bytes("gcm tag", out, want);
    from_hex("e725225529277261125e2034474611d4", want);
    kd_m_gcm_keystream(key, 32'h89abcdef, 64'hf102030405060708, 2 + 15231, out);
    expect_bytes("gcm last keystream block", out, want);
    from_hex("4b62de867905eab3f01d8e452729ccea", want);
    expect_bytes("gcm first ciphertext block", data, want);
    kd_m_gcm_smf(key, 32'h89abcdef, 64'hf102030405060708, aad, data, out, 1);
    expect_true("gcm decrypt", data[0] == 0 && data[243711] == 0);
    from_hex("e1a34c629b34c1074460833865a146b5", want);
    expect_bytes("gcm tag on decrypt", out, want);

    // RS codeword with three errors
    orig = new[255];
    foreach (orig[i]) orig[i] = byte'(i * 37 + 11);
    kd_m_rs_encode_cw(orig);
    cw = new[255] (orig);
    cw[0] ^= 8'h01;
    cw[100] ^= 8'h5a;
    cw[254] ^= 8'hff;
    count = kd_m_rs_decode_cw(cw, 0);
    expect_true($sformatf("rs decide-only gave %0d", count), count == 3 && cw[0] != orig[0]);
    count = kd_m_rs_decode_cw(cw, 1);
    expect_true($sformatf("rs decode gave %0d", count), count == 3);
    expect_bytes("rs corrected", cw, orig);

    // RS row, one error in codeword 5
    foreach (row[i]) row[i] = byte'(i * 13);
    kd_m_rs_encode_row(row);
    row[16*7+5] ^= 8'h80;
    count = kd_m_rs_decode_row(row, 1, result);
    expect_true($sformatf("rs row total %0d", count),
                count == 1 && result[5] == 1 && result[4] == 0);

    // scrambler starts FF FF 4E at the MFAS byte
    kd_m_scramble(frame);
    expect_true("scrambler",
                frame[5] == 0 && frame[6] == 8'hff && frame[7] == 8'hff && frame[8] == 8'h4e);

    foreach (frame[i]) frame[i] = 0;
    frame[14] = 8'hc3;
    expect_true("bip8", kd_m_bip8(frame) == 8'hc3);

    // one clear frame through both models and the lanes
    tx = kd_m_tx_new();
    expect_true("tx load", kd_m_tx_load_key(tx, 1, key, 64'hfedcba9876543210) == 1);
    expect_true("tx counter", kd_m_tx_counter(tx, 1) == 64'hfedcba9876543210);
    kd_m_tx_reset(tx);
    rx = kd_m_rx_new();
    foreach (frame[i]) frame[i] = byte'(i * 7);
    void'(kd_m_tx_frame(tx, frame, 3, 1, -1, otu, line));
    kd_m_lanes_from_frame(line, 45, lanes);
    expect_true($sformatf("lanes: FAS words %04x %04x %04x", lanes[5], lanes[25], lanes[45]),
                lanes[5] == 16'hf6f6 && lanes[25] == 16'hf628 && lanes[45] == 16'h282d);
    foreach (line[i]) line[i] = 0;
    count = kd_m_frame_from_lanes(lanes, line);
    expect_true($sformatf("lanes: marker %0d", count), count == 45);
    void'(kd_m_rx_frame(rx, line, client, info));
    expect_true($sformatf(
                "rx frame: corrected %0d, BEI %0d", info[KD_RX_CORRECTED], info[KD_RX_SM_BEI]),
                info[KD_RX_CORRECTED] == 0 && info[KD_RX_SM_BEI] == 3 && info[KD_RX_SM_BDI] == 1 &&
                client[100] == frame[100] && client[9] == 0 && client[6] == frame[6]);

    // TCM1 sourced with a trail trace and one insertion, sunk at the far receiver
    tcm_a = kd_m_tcm_new();
    tcm_b = kd_m_tcm_new();
    kd_m_tcm_config(tcm_a, 1, KD_TCM_SOURCE, 0, KD_DM_PASS, 0, 0, 0, 0);
    kd_m_tcm_config(tcm_b, 1, 0, KD_TCM_SINK, KD_DM_PASS, 1, 1, 0, 0);
    kd_m_tcm_tti_write(tcm_a, KD_TTI_TX, 2, 6, 8'h5a);
    kd_m_tcm_tti_validate(tcm_a, KD_TTI_TX, 2, 1);
    expect_true("tcm table", kd_m_tcm_tti_read(tcm_a, KD_TTI_TX, 2, 6) == 8'h5a);
    kd_m_tx_reset(tx);
    kd_m_rx_reset(rx);
    kd_m_tx_attach_tcm(tx, tcm_a);
    kd_m_rx_attach_tcm(rx, tcm_b);
    for (int n = 0; n < 8; n++) begin
      foreach (frame[i]) frame[i] = byte'(i * 7 + n);
      frame[6] = byte'(n);
      if (n == 5) kd_m_tcm_inject_bip(tcm_a, 1);
      void'(kd_m_tx_frame(tx, frame, 0, 0, -1, otu, line));
      if (n == 6)
        expect_true($sformatf("tcm source TTI %02x", otu[kd_m_tcm_field_pos(1)]),
                    otu[kd_m_tcm_field_pos(1)] == 8'h5a && otu[kd_m_tti_pos(2)] == 8'h5a);
      void'(kd_m_rx_frame(rx, line, client, info));
      if (n == 6)
        expect_true("tcm sink zeroes",
                    client[kd_m_tcm_field_pos(1)] == 0 && client[kd_m_tcm_field_pos(1)+2] == 0);
    end
    expect_true($sformatf("tcm count %0d", kd_m_tcm_count(tcm_b, 1, KD_TCM_COUNT_BIP)),
                kd_m_tcm_count(tcm_b, 1, KD_TCM_COUNT_BIP) == kd_m_tcm_expected_violations(1));
    // reset starts a transmit break, so the sink has accepted IAE, which is no trail signal fail
    expect_true($sformatf("tcm status %03x", kd_m_tcm_status(tcm_b, 1)),
                kd_m_tcm_status(tcm_b, 1) == (1 << KD_TCM_ST_IAE) &&
                kd_m_tcm_ais_request(tcm_b) == 0);
    kd_m_tcm_rx_loss(tcm_b, 1);
    kd_m_tcm_rx_skip(tcm_b);
    void'(kd_m_rx_frame(rx, line, client, info));
    expect_true("tcm loss", kd_m_tcm_status(tcm_b, 1) == (1 << KD_TCM_ST_IAE | 1 << KD_TCM_ST_TSF) &&
                info[KD_RX_AIS] == 1 && kd_m_tcm_tti_status(tcm_b, 2) == 0);
    kd_m_tcm_config(tcm_a, 2, 0, 0, KD_DM_ORIGINATE, 0, 0, 0, 0);
    kd_m_tcm_layer_config(tcm_a, 0, 0, 0);
    expect_true("tcm dm start", kd_m_tcm_dm_start(tcm_a, 2) == 1 &&
                kd_m_tcm_dm_result(tcm_a, 2) == -1);
    kd_m_tcm_reset(tcm_a);
    expect_true("tcm reset", kd_m_tcm_status(tcm_a, 2) == 0);
    kd_m_tx_attach_tcm(tx, -1);
    kd_m_rx_attach_tcm(rx, -1);

    // channel message, tag and ciphertext from the cryptography package, then through the models
    for (int i = 0; i < 32; i++) kd_m_kex_put_key(i, 8'h3c);
    for (int i = 0; i < 17; i++) kd_m_kex_put(i, byte'(i));
    kd_m_kex_seal(32'h89abcdef, 64'hf102030405060708, 8'h42, 17);
    from_hex("4b63dc857d00ecb4f814844e2b24c2e50b", want);
    foreach (want[i]) out[i % 16] = kd_m_kex_get(i);
    expect_true("kex ciphertext", kd_m_kex_get(0) == want[0] && kd_m_kex_get(16) == want[16]);
    from_hex("95071b33d8e35a38ae7aaf2a721ec818", want);
    foreach (out[i]) out[i] = kd_m_kex_get_tag(i);
    expect_bytes("kex tag", out, want);
    for (int i = 0; i < 17; i++) kd_m_kex_put(i, byte'(i));
    count = kd_m_kex_encode(32'h89abcdef, 64'hf102030405060708, 8'h42, 17, 0);
    expect_true($sformatf("kex wire length %0d, FCS %02x%02x%02x%02x", count, kd_m_kex_get(count - 4),
                          kd_m_kex_get(count - 3), kd_m_kex_get(count - 2), kd_m_kex_get(count - 1)),
                count == 50 && kd_m_kex_get(46) == 8'h4f && kd_m_kex_get(49) == 8'h95);
    for (int i = 0; i < 9; i++) kd_m_kex_put(i, byte'("123456789" >> (8 * (8 - i))));
    expect_true("kex fcs", kd_m_kex_fcs(9) == 32'hcbf43926);
    tx = kd_m_kex_tx_new();
    rx = kd_m_kex_rx_new();
    kd_m_kex_tx_set_id(tx, 32'h89abcdef);
    kd_m_kex_rx_set_id(rx, 32'h89abcdef);
    kd_m_kex_tx_load_key(tx, 64'hf102030405060707);
    kd_m_kex_rx_load_key(rx, 64'hf102030405060706);
    kd_m_kex_rx_set_slots(rx, 4);
    for (int i = 0; i < 17; i++) kd_m_kex_put(i, byte'(i));
    expect_true("kex send", kd_m_kex_tx_send(tx, 8'h42, 17, 0) == KD_KEX_TX_OK &&
                kd_m_kex_tx_seq(tx) == 64'hf102030405060708 && kd_m_kex_tx_queued(tx) == 1);
    for (int i = 0; i < 80; i++) kd_m_kex_rx_byte(rx, kd_m_kex_tx_byte(tx));
    expect_true("kex receive", kd_m_kex_rx_pending(rx) == 1 &&
                kd_m_kex_rx_next(rx) == KD_KEX_EV_ACCEPTED && kd_m_kex_rx_ev_len(rx) == 17 &&
                kd_m_kex_rx_ev_type(rx) == 8'h42 && kd_m_kex_rx_ev_data(rx, 16) == 16 &&
                kd_m_kex_rx_ev_seq(rx) == 64'hf102030405060707 &&
                kd_m_kex_rx_ev_tag(rx, 0) != kd_m_kex_rx_ev_tag(rx, 1) &&
                kd_m_kex_rx_ev_raw_len(rx) >= 50 && kd_m_kex_rx_ev_raw(rx, 0) == 8'h42 &&
                kd_m_kex_rx_ev_at(rx) > 0 && kd_m_kex_rx_floor(rx) == 64'hf102030405060707);
    kd_m_kex_rx_word(rx, 32'h42000011, 0);
    expect_true("kex in frame", kd_m_kex_rx_in_frame(rx) == 1 && kd_m_kex_rx_frame_bytes(rx) == 4);
    kd_m_kex_rx_word(rx, 0, 1);
    expect_true("kex gap", kd_m_kex_rx_next(rx) == KD_KEX_EV_ABORT &&
                kd_m_kex_rx_count(rx, KD_KEX_EV_ABORT) == 1);
    kd_m_kex_rx_release(rx);
    kd_m_kex_hash_key();
    kd_m_kex_stuffing_plain(32'h89abcdef, 64'h1, 8'h42, 4, 32'h5);
    count = kd_m_kex_stuff(0);
    expect_true("kex open", kd_m_kex_open(32'h89abcdef, 64'h1, 8'h42, 1) == 0);
    kd_m_kex_tx_zeroize(tx);
    kd_m_kex_rx_zeroize(rx);
    kd_m_kex_tx_reset(tx);
    kd_m_kex_rx_reset(rx);

    if (errors == 0) $display("KD-PASS model DPI");
    $finish;
  end
endmodule
