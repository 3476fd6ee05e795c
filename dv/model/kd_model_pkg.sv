// DPI imports of the C reference model
package kd_model_pkg;

  // kd_m_tx_frame flags
  localparam int KD_TX_ENCRYPTED = 'h1;
  localparam int KD_TX_LCK = 'h2;
  localparam int KD_TX_BREAK = 'h4;
  localparam int KD_TX_HEADER = 'h8;

  // association states and verdicts
  localparam int KD_RX_HUNT = 0;
  localparam int KD_RX_SYNC = 1;
  localparam int KD_VERDICT_NONE = -1;
  localparam int KD_VERDICT_PASS = 0;
  localparam int KD_VERDICT_MISMATCH = 1;
  localparam int KD_VERDICT_REPLAY = 2;
  localparam int KD_VERDICT_NOKEY = 3;
  localparam int KD_VERDICT_LOST = 4;

  // info[] fields of kd_m_rx_frame
  localparam int KD_RX_CORRECTED = 0;
  localparam int KD_RX_UNCORRECTABLE = 1;
  localparam int KD_RX_SM_BIP = 2;
  localparam int KD_RX_SM_BEI = 3;
  localparam int KD_RX_SM_BDI = 4;
  localparam int KD_RX_PM_BIP = 5;
  localparam int KD_RX_MFAS = 6;
  localparam int KD_RX_VERDICT = 7;
  localparam int KD_RX_STATE = 8;
  localparam int KD_RX_DECRYPTED = 9;
  localparam int KD_RX_AIS = 10;
  localparam int KD_RX_PM_BEI = 11;
  localparam int KD_RX_PM_BDI = 12;
  localparam int KD_RX_PM_STAT = 13;
  localparam int KD_RX_INFO_LEN = 16;

  // TCM levels (k = 1..6) and trail trace layers (0 SM, 1 PM, 2..7 TCM1..TCM6)
  localparam int KD_TCM_LEVELS = 6;
  localparam int KD_TTI_LAYERS = 8;
  localparam int KD_TCM_SOURCE = 1;
  localparam int KD_TCM_MONITOR = 1;
  localparam int KD_TCM_SINK = 2;
  localparam int KD_DM_PASS = 0;
  localparam int KD_DM_LOOPBACK = 1;
  localparam int KD_DM_ORIGINATE = 2;
  localparam int KD_STAT_LTC = 0;
  localparam int KD_STAT_IN_USE = 1;
  localparam int KD_STAT_IAE = 2;
  localparam int KD_STAT_LCK = 5;
  localparam int KD_STAT_OCI = 6;
  localparam int KD_STAT_AIS = 7;
  localparam int KD_BIAE = 11;
  localparam int KD_TCM_IAE_FRAMES = 16;
  localparam int KD_TTI_TX = 0;
  localparam int KD_TTI_EXPECTED = 1;
  localparam int KD_TTI_ACCEPTED = 2;
  localparam int KD_TCM_ST_LTC = 0;
  localparam int KD_TCM_ST_AIS = 1;
  localparam int KD_TCM_ST_LCK = 2;
  localparam int KD_TCM_ST_OCI = 3;
  localparam int KD_TCM_ST_IAE = 4;
  localparam int KD_TCM_ST_BIAE = 5;
  localparam int KD_TCM_ST_BDI = 6;
  localparam int KD_TCM_ST_TIM = 7;
  localparam int KD_TCM_ST_TSF = 8;
  localparam int KD_TCM_ST_DM_RUNNING = 9;
  localparam int KD_TCM_ST_DM_DONE = 10;
  localparam int KD_TCM_ST_DM_FAILED = 11;
  localparam int KD_TCM_COUNT_BIP = 0;
  localparam int KD_TCM_COUNT_BEI = 1;

  // TCM model: scalar arguments only, so both kinds of build import them as they are
  import "DPI-C" function int kd_m_tcm_new();
  import "DPI-C" function void kd_m_tcm_reset(input int handle);
  import "DPI-C" function void kd_m_tcm_config(
    input int handle,
    input int k,
    input int tx_mode,
    input int rx_mode,
    input int dm_mode,
    input int ais_en,
    input int bdi_en,
    input int tim_act,
    input int tim_mode
  );
  import "DPI-C" function void kd_m_tcm_layer_config(
    input int handle,
    input int layer,
    input int tim_act,
    input int tim_mode
  );
  import "DPI-C" function void kd_m_tcm_tti_write(
    input int handle,
    input int tti_table,
    input int layer,
    input int index,
    input int value
  );
  import "DPI-C" function void kd_m_tcm_tti_validate(
    input int handle,
    input int tti_table,
    input int layer,
    input int valid
  );
  import "DPI-C" function int kd_m_tcm_tti_read(
    input int handle,
    input int tti_table,
    input int layer,
    input int index
  );
  import "DPI-C" function void kd_m_tcm_inject_bip(
    input int handle,
    input int k
  );
  import "DPI-C" function int kd_m_tcm_dm_start(
    input int handle,
    input int k
  );
  import "DPI-C" function int kd_m_tcm_dm_result(
    input int handle,
    input int k
  );
  import "DPI-C" function void kd_m_tcm_rx_loss(
    input int handle,
    input int on
  );
  import "DPI-C" function void kd_m_tcm_rx_skip(input int handle);
  import "DPI-C" function int kd_m_tcm_status(
    input int handle,
    input int k
  );
  import "DPI-C" function longint kd_m_tcm_count(
    input int handle,
    input int k,
    input int which
  );
  import "DPI-C" function int kd_m_tcm_tti_status(
    input int handle,
    input int layer
  );
  import "DPI-C" function int kd_m_tcm_ais_request(input int handle);
  import "DPI-C" function int kd_m_tcm_expected_violations(input int injections);
  import "DPI-C" function int kd_m_tcm_field_pos(input int k);
  import "DPI-C" function int kd_m_tti_pos(input int layer);
  import "DPI-C" function void kd_m_tx_attach_tcm(
    input int tx_handle,
    input int tcm_handle
  );
  import "DPI-C" function void kd_m_rx_attach_tcm(
    input int rx_handle,
    input int tcm_handle
  );

  // key-exchange channel: wire constants and receive event kinds
  localparam int KD_KEX_MAX_LEN = 256;
  localparam int KD_KEX_MAX_WIRE = 576;
  localparam int KD_KEX_TX_OK = 0;
  localparam int KD_KEX_EV_FRAME = 0;
  localparam int KD_KEX_EV_ACCEPTED = 1;
  localparam int KD_KEX_EV_FCS = 2;
  localparam int KD_KEX_EV_LEN = 3;
  localparam int KD_KEX_EV_REPLAY = 4;
  localparam int KD_KEX_EV_TAG = 5;
  localparam int KD_KEX_EV_OVERRUN = 6;
  localparam int KD_KEX_EV_ABORT = 7;
  localparam int KD_KEX_EV_KEY = 8;
  localparam int KD_KEX_EV_KINDS = 9;
  localparam string KD_KEX_EV_NAME[KD_KEX_EV_KINDS] = '{
      "frame", "accepted", "fcs", "length", "replay", "tag", "overrun", "abort", "key"
  };

  // channel model, scalar arguments only: arrays go through the key, input and output buffers
  import "DPI-C" function void kd_m_kex_put_key(
    input int index,
    input byte unsigned value
  );
  import "DPI-C" function void kd_m_kex_put(
    input int index,
    input byte unsigned value
  );
  import "DPI-C" function byte unsigned kd_m_kex_get(input int index);
  import "DPI-C" function byte unsigned kd_m_kex_get_tag(input int index);
  import "DPI-C" function int unsigned kd_m_kex_fcs(input int n);
  import "DPI-C" function void kd_m_kex_hash_key();
  import "DPI-C" function void kd_m_kex_seal(
    input int unsigned id,
    input longint unsigned seq,
    input int msg_type,
    input int len
  );
  import "DPI-C" function int kd_m_kex_open(
    input int unsigned id,
    input longint unsigned seq,
    input int msg_type,
    input int len
  );
  import "DPI-C" function int kd_m_kex_encode(
    input int unsigned id,
    input longint unsigned seq,
    input int msg_type,
    input int len,
    input int inject_tag
  );
  import "DPI-C" function int kd_m_kex_stuff(input int n);
  import "DPI-C" function void kd_m_kex_stuffing_plain(
    input int unsigned id,
    input longint unsigned seq,
    input int msg_type,
    input int len,
    input int unsigned pattern
  );
  import "DPI-C" function int kd_m_kex_tx_new();
  import "DPI-C" function void kd_m_kex_tx_reset(input int handle);
  import "DPI-C" function void kd_m_kex_tx_set_id(
    input int handle,
    input int unsigned id
  );
  import "DPI-C" function void kd_m_kex_tx_load_key(
    input int handle,
    input longint unsigned seq
  );
  import "DPI-C" function void kd_m_kex_tx_zeroize(input int handle);
  import "DPI-C" function longint unsigned kd_m_kex_tx_seq(input int handle);
  import "DPI-C" function int kd_m_kex_tx_send(
    input int handle,
    input int msg_type,
    input int len,
    input int inject_tag
  );
  import "DPI-C" function int kd_m_kex_tx_queued(input int handle);
  import "DPI-C" function byte unsigned kd_m_kex_tx_byte(input int handle);
  import "DPI-C" function int kd_m_kex_rx_new();
  import "DPI-C" function void kd_m_kex_rx_reset(input int handle);
  import "DPI-C" function void kd_m_kex_rx_set_id(
    input int handle,
    input int unsigned id
  );
  import "DPI-C" function void kd_m_kex_rx_load_key(
    input int handle,
    input longint unsigned floor
  );
  import "DPI-C" function void kd_m_kex_rx_zeroize(input int handle);
  import "DPI-C" function longint unsigned kd_m_kex_rx_floor(input int handle);
  import "DPI-C" function void kd_m_kex_rx_set_slots(
    input int handle,
    input int free_slots
  );
  import "DPI-C" function void kd_m_kex_rx_release(input int handle);
  import "DPI-C" function void kd_m_kex_rx_byte(
    input int handle,
    input byte unsigned value
  );
  import "DPI-C" function void kd_m_kex_rx_word(
    input int handle,
    input int unsigned word,
    input int gap
  );
  import "DPI-C" function int kd_m_kex_rx_in_frame(input int handle);
  import "DPI-C" function int kd_m_kex_rx_frame_bytes(input int handle);
  import "DPI-C" function int kd_m_kex_rx_next(input int handle);
  import "DPI-C" function int kd_m_kex_rx_pending(input int handle);
  import "DPI-C" function int kd_m_kex_rx_ev_type(input int handle);
  import "DPI-C" function int kd_m_kex_rx_ev_len(input int handle);
  import "DPI-C" function longint unsigned kd_m_kex_rx_ev_seq(input int handle);
  import "DPI-C" function byte unsigned kd_m_kex_rx_ev_data(
    input int handle,
    input int index
  );
  import "DPI-C" function byte unsigned kd_m_kex_rx_ev_tag(
    input int handle,
    input int index
  );
  import "DPI-C" function int kd_m_kex_rx_ev_raw_len(input int handle);
  import "DPI-C" function byte unsigned kd_m_kex_rx_ev_raw(
    input int handle,
    input int index
  );
  import "DPI-C" function longint kd_m_kex_rx_ev_at(input int handle);
  import "DPI-C" function longint kd_m_kex_rx_count(
    input int handle,
    input int kind
  );

  // Builds that define KD_DPI_FIXED get the same functions with fixed-size
  // arrays underneath, because Verilator rejects open arrays in an import.
`ifdef KD_DPI_FIXED
  `include "kd_model_fixed.svh"
`else

  // RS(255,239)
  import "DPI-C" function void kd_m_rs_encode_cw(inout byte unsigned cw[]);
  import "DPI-C" function int kd_m_rs_decode_cw(
    inout byte unsigned cw[],
    input int correct
  );
  import "DPI-C" function void kd_m_rs_encode_row(inout byte unsigned row[]);
  import "DPI-C" function int kd_m_rs_decode_row(
    inout byte unsigned row[],
    input int correct,
    inout int cw_result[]
  );

  // AES-256 and GCM
  import "DPI-C" function void kd_m_aes256_block(
    input byte unsigned key[],
    input byte unsigned blk_in[],
    inout byte unsigned blk_out[]
  );
  import "DPI-C" function void kd_m_gcm_smf(
    input byte unsigned key[],
    input int unsigned aid,
    input longint unsigned ctr,
    input byte unsigned aad[],
    inout byte unsigned data[],
    inout byte unsigned tag[],
    input int decrypt
  );
  import "DPI-C" function void kd_m_gcm_keystream(
    input byte unsigned key[],
    input int unsigned aid,
    input longint unsigned ctr,
    input int unsigned block,
    inout byte unsigned ks[]
  );
  import "DPI-C" function void kd_m_ghash(
    input byte unsigned h[],
    input byte unsigned aad[],
    input int aad_len,
    input byte unsigned ct[],
    input int ct_len,
    inout byte unsigned out[]
  );

  // frame primitives
  import "DPI-C" function void kd_m_scramble(inout byte unsigned frame[]);
  import "DPI-C" function int kd_m_bip8(input byte unsigned frame[]);

  // transmit model, one handle per instance
  import "DPI-C" function int kd_m_tx_new();
  import "DPI-C" function void kd_m_tx_reset(input int handle);
  import "DPI-C" function void kd_m_tx_config(
    input int handle,
    input int secure,
    input int unsigned aid
  );
  import "DPI-C" function int kd_m_tx_load_key(
    input int handle,
    input int slot,
    input byte unsigned key[],
    input longint unsigned ctr
  );
  import "DPI-C" function void kd_m_tx_select_slot(
    input int handle,
    input int slot
  );
  import "DPI-C" function void kd_m_tx_zeroize(input int handle);
  import "DPI-C" function longint unsigned kd_m_tx_counter(
    input int handle,
    input int slot
  );
  import "DPI-C" function int kd_m_tx_slot_active(input int handle);
  import "DPI-C" function int kd_m_tx_frame(
    input int handle,
    input byte unsigned client[],
    input int sm_bei,
    input int sm_bdi,
    input int break_word,
    inout byte unsigned otu[],
    inout byte unsigned line[]
  );
  import "DPI-C" function void kd_m_tx_last_tag(
    input int handle,
    inout byte unsigned tag[]
  );

  // receive model
  import "DPI-C" function int kd_m_rx_new();
  import "DPI-C" function void kd_m_rx_reset(input int handle);
  import "DPI-C" function void kd_m_rx_config(
    input int handle,
    input int secure,
    input int unsigned aid,
    input int ais_on_fail,
    input int mismatch_limit,
    input int correct
  );
  import "DPI-C" function void kd_m_rx_load_key(
    input int handle,
    input int slot,
    input byte unsigned key[],
    input longint unsigned floor
  );
  import "DPI-C" function void kd_m_rx_zeroize(input int handle);
  import "DPI-C" function void kd_m_rx_loss(input int handle);
  import "DPI-C" function longint unsigned kd_m_rx_floor(
    input int handle,
    input int slot
  );
  import "DPI-C" function int kd_m_rx_state(input int handle);
  import "DPI-C" function int kd_m_rx_frame(
    input int handle,
    input byte unsigned line[],
    inout byte unsigned client[],
    inout int info[]
  );

  // lanes: lanes[k * 20 + L] is lane word k of logical lane L
  import "DPI-C" function void kd_m_lanes_from_frame(
    input byte unsigned frame[],
    input int n,
    inout shortint unsigned lanes[]
  );
  import "DPI-C" function int kd_m_frame_from_lanes(
    input shortint unsigned lanes[],
    inout byte unsigned frame[]
  );

`endif

endpackage
