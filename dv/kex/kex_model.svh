  // Calls into the channel model (dv/model/kd_model_kex.h), included into tb_kex

  // receiver model of each direction, at the far end of the sender d
  int rx_model[ENDS];

  function automatic void model_key(input byte unsigned key[32]);
    for (int k = 0; k < 32; k++) kd_model_pkg::kd_m_kex_put_key(k, key[k]);
  endfunction

  // stuffed frame without flags of a message, optionally with the tag insertion
  function automatic void model_frame(input byte unsigned key[32], input int unsigned id,
                                      input byte unsigned mtype, input longint unsigned seq,
                                      ref byte unsigned plain[$], input bit flip_tag,
                                      ref byte unsigned coded[$]);
    int n;
    model_key(key);
    foreach (plain[k]) kd_model_pkg::kd_m_kex_put(k, plain[k]);
    n = kd_model_pkg::kd_m_kex_encode(id, seq, mtype, plain.size(), flip_tag);
    coded.delete();
    for (int k = 0; k < n; k++) coded.push_back(kd_model_pkg::kd_m_kex_get(k));
  endfunction

  // unstuffed frame (header, ciphertext, tag, FCS) of a random message of len bytes
  function automatic void model_frame_raw(input byte unsigned key[32], input int unsigned id,
                                          input byte unsigned mtype, input longint unsigned seq,
                                          input int len, ref byte unsigned raw[$]);
    byte unsigned cipher[$];
    byte unsigned tag[16];
    int unsigned fcs;
    model_key(key);
    for (int k = 0; k < len; k++) kd_model_pkg::kd_m_kex_put(k, 8'($urandom));
    kd_model_pkg::kd_m_kex_seal(id, seq, mtype, len);
    for (int k = 0; k < len; k++) cipher.push_back(kd_model_pkg::kd_m_kex_get(k));
    for (int k = 0; k < 16; k++) tag[k] = kd_model_pkg::kd_m_kex_get_tag(k);
    raw.delete();
    raw.push_back(mtype);
    raw.push_back(8'h00);
    raw.push_back(8'(len >> 8));
    raw.push_back(8'(len));
    for (int k = 7; k >= 0; k--) raw.push_back(seq[8*k+:8]);
    foreach (cipher[k]) raw.push_back(cipher[k]);
    for (int k = 0; k < 16; k++) raw.push_back(tag[k]);
    foreach (raw[k]) kd_model_pkg::kd_m_kex_put(k, raw[k]);
    fcs = kd_model_pkg::kd_m_kex_fcs(raw.size());
    for (int k = 0; k < 4; k++) raw.push_back(fcs[8*k+:8]);
  endfunction

  // plaintext whose ciphertext is all 0x7E and 0x7D, the worst stuffing
  function automatic void model_stuffing_plain(input byte unsigned key[32], input int unsigned id,
                                               input byte unsigned mtype,
                                               input longint unsigned seq, input int len,
                                               ref byte unsigned plain[$]);
    model_key(key);
    kd_model_pkg::kd_m_kex_stuffing_plain(id, seq, mtype, len, $urandom);
    plain.delete();
    for (int k = 0; k < len; k++) plain.push_back(kd_model_pkg::kd_m_kex_get(k));
  endfunction

  function automatic void model_rx_open(input int d);
    rx_model[d] = kd_model_pkg::kd_m_kex_rx_new();
    kd_model_pkg::kd_m_kex_rx_set_slots(rx_model[d], KD_KEX_SLOTS_N);
  endfunction

  // the receiving end 1-d was reset
  function automatic void model_rx_restart(input int d);
    kd_model_pkg::kd_m_kex_rx_reset(rx_model[d]);
    kd_model_pkg::kd_m_kex_rx_set_slots(rx_model[d], KD_KEX_SLOTS_N);
  endfunction

  function automatic void model_rx_key(input int d, input byte unsigned key[32],
                                       input longint unsigned floor);
    model_key(key);
    kd_model_pkg::kd_m_kex_rx_load_key(rx_model[d], floor);
  endfunction

  function automatic longint unsigned model_floor(input int d);
    return kd_model_pkg::kd_m_kex_rx_floor(rx_model[d]);
  endfunction
