// Key-exchange channel. Messages written through the register window are
// encrypted in place by the job engine and framed onto the line one word a
// frame. Received frames are stored, checked and decrypted in place before
// software may read them. Everything runs in pclk.
module kd_kex (
    pclk,
    presetn,
    reg_req,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_strb,
    reg_rdata,
    reg_err,
    key_ld_tx,
    key_ld_rx,
    key_ld_key,
    key_ld_seq,
    key_ld_refuse,
    zeroize,
    snap,
    snap_clear,
    inj_tag,
    inj_tx_single,
    inj_tx_double,
    inj_rx_single,
    inj_rx_double,
    irq,
    tx_en,
    rx_en,
    line_tx_word,
    line_tx_valid,
    line_tx_take,
    line_ready,
    line_tx_underrun,
    line_rx_valid,
    line_rx_word,
    line_rx_gap
);

  `include "kd_kex.vh"

  input wire pclk;
  input wire presetn;
  // register window
  input wire reg_req;
  input wire reg_write;
  input wire [KD_KEX_ADDR_W-1:0] reg_addr;
  input wire [31:0] reg_wdata;
  input wire [3:0] reg_strb;
  output wire [31:0] reg_rdata;
  output wire reg_err;
  // key loads and commands from the block registers
  input wire key_ld_tx;
  input wire key_ld_rx;
  input wire [KD_KEX_KEY_W-1:0] key_ld_key;
  input wire [KD_KEX_SEQ_W-1:0] key_ld_seq;
  output wire key_ld_refuse;
  input wire zeroize;
  input wire snap;
  input wire snap_clear;
  input wire inj_tag;
  input wire inj_tx_single;
  input wire inj_tx_double;
  input wire inj_rx_single;
  input wire inj_rx_double;
  output wire irq;
  output wire tx_en;
  output wire rx_en;
  // line words
  output wire [31:0] line_tx_word;
  output wire line_tx_valid;
  input wire line_tx_take;
  input wire line_ready;
  input wire line_tx_underrun;
  input wire line_rx_valid;
  input wire [31:0] line_rx_word;
  input wire line_rx_gap;

  localparam SW = KD_KEX_SLOT_W;
  localparam INC_W = KD_KEX_INC_W;
  localparam STATES_W = KD_KEX_STATE_W * KD_KEX_SLOTS_N;

  // registers

  wire [KD_KEX_ID_W-1:0] tx_id;
  wire [KD_KEX_ID_W-1:0] rx_id;
  wire send_acc;
  wire [KD_KEX_LEN_W-1:0] send_len;
  wire [7:0] send_type;
  wire txd_acc;
  wire rxd_acc;
  wire release_acc;
  wire kex_zero_cmd;
  wire ev_refused;
  wire [3:0] bank_sel;
  wire [KD_KEX_CNT_W-1:0] bank_rdata;
  wire [KD_KEX_AL_W-1:0] alarm_set;

  wire stop;
  wire zero_start;
  wire zero_busy;
  wire [KD_KEX_ROW_W-1:0] zero_row;
  wire fill_valid;
  wire [SW-1:0] fill_slot;
  wire [KD_KEX_WORD_W:0] fill_words;
  wire tx_busy;
  wire [2:0] tx_committed;
  wire rd_valid;
  wire [2:0] rx_count;
  wire rd_damaged;
  wire [7:0] rd_type;
  wire [KD_KEX_LEN_W-1:0] rd_len;
  wire [KD_KEX_SEQ_W-1:0] rd_seq;
  wire [31:0] rd_word;
  wire [STATES_W-1:0] tx_states;
  wire [STATES_W-1:0] rx_states;
  wire tx_key_valid;
  wire rx_key_valid;
  wire tx_key_busy;
  wire rx_key_busy;
  wire key_usable;
  wire [KD_KEX_SEQ_W-1:0] tx_seq;
  wire [KD_KEX_SEQ_W-1:0] rx_floor;
  wire engine_idle;
  wire engine_busy;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire on_wire;

  kd_kex_regs u_regs (
      .clk         (pclk),
      .rst_n       (presetn),
      .reg_req     (reg_req),
      .reg_write   (reg_write),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_strb    (reg_strb),
      .reg_rdata   (reg_rdata),
      .reg_err     (reg_err),
      .tx_en       (tx_en),
      .rx_en       (rx_en),
      .tx_id       (tx_id),
      .rx_id       (rx_id),
      .send_acc    (send_acc),
      .send_len    (send_len),
      .send_type   (send_type),
      .txd_acc     (txd_acc),
      .rxd_acc     (rxd_acc),
      .release_acc (release_acc),
      .zero_cmd    (kex_zero_cmd),
      .ev_refused  (ev_refused),
      .zero_busy   (zero_busy),
      .fill_valid  (fill_valid),
      .fill_slot   (fill_slot),
      .fill_words  (fill_words),
      .tx_committed(tx_committed),
      .rd_valid    (rd_valid),
      .rx_count    (rx_count),
      .rd_damaged  (rd_damaged),
      .tx_key_valid(tx_key_valid),
      .rx_key_valid(rx_key_valid),
      .tx_key_busy (tx_key_busy),
      .rx_key_busy (rx_key_busy),
      .engine_busy (engine_busy),
      .on_wire     (on_wire),
      .line_ready  (line_ready),
      .rd_type     (rd_type),
      .rd_len      (rd_len),
      .rd_seq      (rd_seq),
      .rd_word     (rd_word),
      .tx_seq      (tx_seq),
      .rx_floor    (rx_floor),
      .tx_states   (tx_states),
      .rx_states   (rx_states),
      .bank_sel    (bank_sel),
      .bank_rdata  (bank_rdata),
      .alarm_set   (alarm_set),
      .irq         (irq)
  );

  // keys, sequence numbers and zeroize

  wire tx_load;
  wire rx_apply;
  wire rx_load_pend;
  wire hkey_done_tx;
  wire hkey_done_rx;
  wire [KD_KEX_KEY_W-1:0] key_tx;
  wire [KD_KEX_KEY_W-1:0] key_rx;
  wire [KD_KEX_BLK_W-1:0] hkey_tx;
  wire [KD_KEX_BLK_W-1:0] hkey_rx;
  wire [KD_KEX_BLK_W-1:0] job_out;
  wire floor_req;
  wire [KD_KEX_SEQ_W-1:0] floor_seq;
  wire floor_ok;

  kd_kex_keys u_keys (
      .clk          (pclk),
      .rst_n        (presetn),
      .zero_cmd     (zeroize || kex_zero_cmd),
      .key_ld_tx    (key_ld_tx),
      .key_ld_rx    (key_ld_rx),
      .key_ld_key   (key_ld_key),
      .key_ld_seq   (key_ld_seq),
      .key_ld_refuse(key_ld_refuse),
      .send_acc     (send_acc),
      .tx_busy      (tx_busy),
      .engine_idle  (engine_idle),
      .hkey_done_tx (hkey_done_tx),
      .hkey_done_rx (hkey_done_rx),
      .job_out      (job_out),
      .floor_req    (floor_req),
      .floor_seq    (floor_seq),
      .floor_ok     (floor_ok),
      .stop         (stop),
      .zero_start   (zero_start),
      .zero_busy    (zero_busy),
      .zero_row     (zero_row),
      .tx_load      (tx_load),
      .rx_apply     (rx_apply),
      .rx_load_pend (rx_load_pend),
      .key_tx       (key_tx),
      .key_rx       (key_rx),
      .hkey_tx      (hkey_tx),
      .hkey_rx      (hkey_rx),
      .tx_key_valid (tx_key_valid),
      .rx_key_valid (rx_key_valid),
      .tx_key_busy  (tx_key_busy),
      .rx_key_busy  (rx_key_busy),
      .key_usable   (key_usable),
      .tx_seq       (tx_seq),
      .rx_floor     (rx_floor)
  );

  // slot RAMs

  wire txf_mem_req;
  wire [KD_KEX_ROW_W-1:0] txf_mem_row;
  wire txf_mem_gnt;
  wire rxf_mem_req;
  wire [KD_KEX_ROW_W-1:0] rxf_mem_row;
  wire [31:0] rxf_mem_wdata;
  wire txm_req;
  wire [KD_KEX_ROW_W-1:0] txm_row;
  wire [31:0] txm_wdata;
  wire txm_gnt;
  wire rxm_req;
  wire [KD_KEX_ROW_W-1:0] rxm_row;
  wire rxm_gnt;
  wire eng_mem_req;
  wire eng_mem_dir;
  wire eng_mem_we;
  wire [KD_KEX_ROW_W-1:0] eng_mem_row;
  wire [31:0] eng_mem_wdata;
  wire tx_eng_gnt;
  wire rx_eng_gnt;

  wire [31:0] tx_rd_data;
  wire tx_rd_double;
  wire tx_rd_line;
  wire tx_rd_eng;
  wire tx_ev_corr;
  wire tx_ev_uncorr;
  wire [31:0] rx_rd_data;
  wire rx_rd_double;
  wire rx_rd_apb;
  wire rx_ev_corr;
  wire rx_ev_uncorr;

  // the transmit RAM has no data port reads and the receive RAM no line reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire tx_rd_apb;
  wire rx_rd_line;
  wire rx_rd_eng;
  wire rxf_mem_gnt;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_kex_mem u_tx_mem (
      .clk       (pclk),
      .rst_n     (presetn),
      .stop      (stop),
      .line_req  (txf_mem_req),
      .line_we   (1'b0),
      .line_row  (txf_mem_row),
      .line_wdata(32'd0),
      .line_gnt  (txf_mem_gnt),
      .apb_req   (txm_req),
      .apb_we    (1'b1),
      .apb_row   (txm_row),
      .apb_wdata (txm_wdata),
      .apb_gnt   (txm_gnt),
      .eng_req   (eng_mem_req && !eng_mem_dir),
      .eng_we    (eng_mem_we),
      .eng_row   (eng_mem_row),
      .eng_wdata (eng_mem_wdata),
      .eng_gnt   (tx_eng_gnt),
      .zero_req  (zero_busy),
      .zero_row  (zero_row),
      .inj_single(inj_tx_single),
      .inj_double(inj_tx_double),
      .inj_clear (zero_start),
      .rd_data   (tx_rd_data),
      .rd_double (tx_rd_double),
      .rd_line   (tx_rd_line),
      .rd_apb    (tx_rd_apb),
      .rd_eng    (tx_rd_eng),
      .ev_corr   (tx_ev_corr),
      .ev_uncorr (tx_ev_uncorr)
  );

  kd_kex_mem u_rx_mem (
      .clk       (pclk),
      .rst_n     (presetn),
      .stop      (stop),
      .line_req  (rxf_mem_req),
      .line_we   (1'b1),
      .line_row  (rxf_mem_row),
      .line_wdata(rxf_mem_wdata),
      .line_gnt  (rxf_mem_gnt),
      .apb_req   (rxm_req),
      .apb_we    (1'b0),
      .apb_row   (rxm_row),
      .apb_wdata (32'd0),
      .apb_gnt   (rxm_gnt),
      .eng_req   (eng_mem_req && eng_mem_dir),
      .eng_we    (eng_mem_we),
      .eng_row   (eng_mem_row),
      .eng_wdata (eng_mem_wdata),
      .eng_gnt   (rx_eng_gnt),
      .zero_req  (zero_busy),
      .zero_row  (zero_row),
      .inj_single(inj_rx_single),
      .inj_double(inj_rx_double),
      .inj_clear (zero_start),
      .rd_data   (rx_rd_data),
      .rd_double (rx_rd_double),
      .rd_line   (rx_rd_line),
      .rd_apb    (rx_rd_apb),
      .rd_eng    (rx_rd_eng),
      .ev_corr   (rx_ev_corr),
      .ev_uncorr (rx_ev_uncorr)
  );

  // framer and deframer

  wire next_valid;
  wire [SW-1:0] next_slot;
  wire [SW-1:0] cur_slot;
  wire [7:0] cur_type;
  wire [KD_KEX_LEN_W-1:0] cur_len;
  wire [KD_KEX_SEQ_W-1:0] cur_seq;
  wire [KD_KEX_BLK_W-1:0] cur_tag;
  wire msg_wire;
  wire msg_ecc;
  wire msg_lost;
  wire msg_sent;
  wire [SW-1:0] close_slot;
  wire close_lost;

  kd_kex_txf u_txf (
      .clk          (pclk),
      .rst_n        (presetn),
      .tx_en        (tx_en),
      .line_ready   (line_ready),
      .stop         (stop),
      .zero_start   (zero_start),
      .next_valid   (next_valid),
      .next_slot    (next_slot),
      .cur_slot     (cur_slot),
      .cur_type     (cur_type),
      .cur_len      (cur_len),
      .cur_seq      (cur_seq),
      .cur_tag      (cur_tag),
      .msg_wire     (msg_wire),
      .msg_ecc      (msg_ecc),
      .msg_lost     (msg_lost),
      .msg_sent     (msg_sent),
      .close_slot   (close_slot),
      .close_lost   (close_lost),
      .on_wire      (on_wire),
      .mem_req      (txf_mem_req),
      .mem_row      (txf_mem_row),
      .mem_gnt      (txf_mem_gnt),
      .mem_rvalid   (tx_rd_line),
      .mem_rdata    (tx_rd_data),
      .mem_rdouble  (tx_rd_double),
      .line_tx_word (line_tx_word),
      .line_tx_valid(line_tx_valid),
      .line_tx_take (line_tx_take)
  );

  wire slot_free;
  wire [SW-1:0] slot_pick;
  wire [KD_KEX_SEQ_W-1:0] filter_max;
  wire store_start;
  wire [SW-1:0] store_slot;
  wire store_drop;
  wire close_ok;
  wire [7:0] hdr_type;
  wire [KD_KEX_LEN_W-1:0] hdr_len;
  wire [KD_KEX_SEQ_W-1:0] hdr_seq;
  wire [KD_KEX_BLK_W-1:0] hdr_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rxf_bytes_left;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rxf_ev_fcs;
  wire rxf_ev_len;
  wire rxf_ev_replay;
  wire rxf_ev_abort;
  wire rxf_ev_overrun;
  wire rxf_ev_key;

  kd_kex_rxf u_rxf (
      .clk          (pclk),
      .rst_n        (presetn),
      .rx_en        (rx_en),
      .line_ready   (line_ready),
      .stop         (stop),
      .kill         (rx_apply || zero_start),
      .line_rx_valid(line_rx_valid),
      .line_rx_word (line_rx_word),
      .line_rx_gap  (line_rx_gap),
      .slot_free    (slot_free),
      .slot_pick    (slot_pick),
      .filter_max   (filter_max),
      .key_usable   (key_usable),
      .store_start  (store_start),
      .store_slot   (store_slot),
      .store_drop   (store_drop),
      .close_ok     (close_ok),
      .hdr_type     (hdr_type),
      .hdr_len      (hdr_len),
      .hdr_seq      (hdr_seq),
      .hdr_tag      (hdr_tag),
      .bytes_left   (rxf_bytes_left),
      .mem_req      (rxf_mem_req),
      .mem_row      (rxf_mem_row),
      .mem_wdata    (rxf_mem_wdata),
      .ev_fcs       (rxf_ev_fcs),
      .ev_len       (rxf_ev_len),
      .ev_replay    (rxf_ev_replay),
      .ev_abort     (rxf_ev_abort),
      .ev_overrun   (rxf_ev_overrun),
      .ev_key       (rxf_ev_key)
  );

  // slots, data ports and job dispatch

  wire job_start;
  wire [KD_KEX_JOB_W-1:0] job_kind;
  wire job_dir;
  wire [SW-1:0] job_slot;
  wire [7:0] job_type;
  wire [KD_KEX_LEN_W-1:0] job_len;
  wire [KD_KEX_SEQ_W-1:0] job_seq;
  wire [KD_KEX_BLK_W-1:0] job_tag;
  wire job_busy;
  wire job_done;
  wire [KD_KEX_RES_W-1:0] job_result;
  wire ev_tx_freed;
  wire [2:0] ev_tx_lost;
  wire [1:0] ev_tx_ecc;
  wire ev_rx_accepted;
  wire ev_tag;
  wire ev_job_replay;
  wire ev_rx_ecc;
  wire [2:0] ev_rx_key;

  kd_kex_slots u_slots (
      .clk           (pclk),
      .rst_n         (presetn),
      .stop          (stop),
      .zero_start    (zero_start),
      .send_acc      (send_acc),
      .send_len      (send_len),
      .send_type     (send_type),
      .send_seq      (tx_seq),
      .txd_acc       (txd_acc),
      .txd_data      (reg_wdata),
      .rxd_acc       (rxd_acc),
      .release_acc   (release_acc),
      .inj_tag       (inj_tag),
      .tx_load       (tx_load),
      .rx_apply      (rx_apply),
      .rx_load_pend  (rx_load_pend),
      .rx_floor      (rx_floor),
      .hkey_done_tx  (hkey_done_tx),
      .hkey_done_rx  (hkey_done_rx),
      .next_valid    (next_valid),
      .next_slot     (next_slot),
      .cur_slot      (cur_slot),
      .cur_type      (cur_type),
      .cur_len       (cur_len),
      .cur_seq       (cur_seq),
      .cur_tag       (cur_tag),
      .msg_wire      (msg_wire),
      .msg_ecc       (msg_ecc),
      .msg_lost      (msg_lost),
      .msg_sent      (msg_sent),
      .close_slot    (close_slot),
      .close_lost    (close_lost),
      .slot_free     (slot_free),
      .slot_pick     (slot_pick),
      .filter_max    (filter_max),
      .store_start   (store_start),
      .store_slot    (store_slot),
      .store_drop    (store_drop),
      .close_ok      (close_ok),
      .hdr_type      (hdr_type),
      .hdr_len       (hdr_len),
      .hdr_seq       (hdr_seq),
      .hdr_tag       (hdr_tag),
      .job_start     (job_start),
      .job_kind      (job_kind),
      .job_dir       (job_dir),
      .job_slot      (job_slot),
      .job_type      (job_type),
      .job_len       (job_len),
      .job_seq       (job_seq),
      .job_tag       (job_tag),
      .job_busy      (job_busy),
      .job_done      (job_done),
      .job_result    (job_result),
      .job_out       (job_out),
      .engine_idle   (engine_idle),
      .engine_busy   (engine_busy),
      .txm_req       (txm_req),
      .txm_row       (txm_row),
      .txm_wdata     (txm_wdata),
      .txm_gnt       (txm_gnt),
      .rxm_req       (rxm_req),
      .rxm_row       (rxm_row),
      .rxm_gnt       (rxm_gnt),
      .rxm_rvalid    (rx_rd_apb),
      .rxm_rdata     (rx_rd_data),
      .rxm_rdouble   (rx_rd_double),
      .fill_valid    (fill_valid),
      .fill_slot     (fill_slot),
      .fill_words    (fill_words),
      .tx_busy       (tx_busy),
      .tx_committed  (tx_committed),
      .rd_valid      (rd_valid),
      .rx_count      (rx_count),
      .rd_damaged    (rd_damaged),
      .rd_type       (rd_type),
      .rd_len        (rd_len),
      .rd_seq        (rd_seq),
      .rd_word       (rd_word),
      .rd_ready      (rd_ready),
      .tx_states     (tx_states),
      .rx_states     (rx_states),
      .ev_tx_freed   (ev_tx_freed),
      .ev_tx_lost    (ev_tx_lost),
      .ev_tx_ecc     (ev_tx_ecc),
      .ev_rx_accepted(ev_rx_accepted),
      .ev_tag        (ev_tag),
      .ev_replay     (ev_job_replay),
      .ev_rx_ecc     (ev_rx_ecc),
      .ev_rx_key     (ev_rx_key)
  );

  // engine

  wire [31:0] eng_mem_rdata = tx_rd_eng ? tx_rd_data : rx_rd_data;
  wire eng_mem_rdouble = tx_rd_eng ? tx_rd_double : rx_rd_double;
  wire eng_mem_gnt = eng_mem_dir ? rx_eng_gnt : tx_eng_gnt;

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
      .id_tx      (tx_id),
      .id_rx      (rx_id),
      .job_busy   (job_busy),
      .job_done   (job_done),
      .job_result (job_result),
      .job_out    (job_out),
      .floor_req  (floor_req),
      .floor_seq  (floor_seq),
      .floor_ok   (floor_ok && !stop),
      .mem_req    (eng_mem_req),
      .mem_dir    (eng_mem_dir),
      .mem_we     (eng_mem_we),
      .mem_row    (eng_mem_row),
      .mem_wdata  (eng_mem_wdata),
      .mem_gnt    (eng_mem_gnt),
      .mem_rdata  (eng_mem_rdata),
      .mem_rdouble(eng_mem_rdouble)
  );

  // counters and alarms

  wire [INC_W*KD_KEX_CNT_NUM-1:0] inc;

  assign inc[INC_W*KD_KEX_CNT_TX_SENT+:INC_W] = {2'd0, msg_sent};
  assign inc[INC_W*KD_KEX_CNT_RX_ACCEPTED+:INC_W] = {2'd0, ev_rx_accepted};
  assign inc[INC_W*KD_KEX_CNT_DROP_FCS+:INC_W] = {2'd0, rxf_ev_fcs};
  assign inc[INC_W*KD_KEX_CNT_DROP_LEN+:INC_W] = {2'd0, rxf_ev_len};
  assign inc[INC_W*KD_KEX_CNT_DROP_REPLAY+:INC_W] = {2'd0, rxf_ev_replay} + {2'd0, ev_job_replay};
  assign inc[INC_W*KD_KEX_CNT_DROP_TAG+:INC_W] = {2'd0, ev_tag};
  assign inc[INC_W*KD_KEX_CNT_DROP_OVERRUN+:INC_W] = {2'd0, rxf_ev_overrun};
  assign inc[INC_W*KD_KEX_CNT_DROP_ABORT+:INC_W] = {2'd0, rxf_ev_abort};
  assign inc[INC_W*KD_KEX_CNT_RX_DROP_ECC+:INC_W] = {2'd0, ev_rx_ecc};
  assign inc[INC_W*KD_KEX_CNT_RX_DROP_KEY+:INC_W] = ev_rx_key + {2'd0, rxf_ev_key};
  assign inc[INC_W*KD_KEX_CNT_TX_DROP_ECC+:INC_W] = {1'b0, ev_tx_ecc};
  assign inc[INC_W*KD_KEX_CNT_TX_LOST+:INC_W] = ev_tx_lost;
  assign inc[INC_W*KD_KEX_CNT_UNDERRUN+:INC_W] = {2'd0, line_tx_underrun};
  assign inc[INC_W*KD_KEX_CNT_ECC_CORR+:INC_W] = {2'd0, tx_ev_corr} + {2'd0, rx_ev_corr};
  assign inc[INC_W*KD_KEX_CNT_ECC_UNCORR+:INC_W] = {2'd0, tx_ev_uncorr} + {2'd0, rx_ev_uncorr};
  assign inc[INC_W*KD_KEX_CNT_REFUSED+:INC_W] = {2'd0, ev_refused};

  kd_kex_cnt u_cnt (
      .clk       (pclk),
      .rst_n     (presetn),
      .snap      (snap),
      .snap_clear(snap_clear),
      .inc       (inc),
      .bank_sel  (bank_sel),
      .bank_rdata(bank_rdata)
  );

  // an alarm bit is set by any increment of its counters
  wire [KD_KEX_CNT_NUM-1:0] counted;

  genvar index;
  generate
    for (index = 0; index < KD_KEX_CNT_NUM; index = index + 1) begin : g_counted
      assign counted[index] = |inc[INC_W*index+:INC_W];
    end
  endgenerate

  assign alarm_set[KD_KEX_AL_RX_MSG] = counted[KD_KEX_CNT_RX_ACCEPTED];
  assign alarm_set[KD_KEX_AL_TX_FREED] = ev_tx_freed;
  assign alarm_set[KD_KEX_AL_DROP_FCS] = counted[KD_KEX_CNT_DROP_FCS];
  assign alarm_set[KD_KEX_AL_DROP_LEN] = counted[KD_KEX_CNT_DROP_LEN];
  assign alarm_set[KD_KEX_AL_DROP_REPLAY] = counted[KD_KEX_CNT_DROP_REPLAY];
  assign alarm_set[KD_KEX_AL_DROP_TAG] = counted[KD_KEX_CNT_DROP_TAG];
  assign alarm_set[KD_KEX_AL_DROP_OVERRUN] = counted[KD_KEX_CNT_DROP_OVERRUN];
  assign alarm_set[KD_KEX_AL_DROP_ABORT] = counted[KD_KEX_CNT_DROP_ABORT];
  assign alarm_set[KD_KEX_AL_DROP_ECC] = counted[KD_KEX_CNT_RX_DROP_ECC] ||
      counted[KD_KEX_CNT_TX_DROP_ECC];
  assign alarm_set[KD_KEX_AL_DROP_KEY] = counted[KD_KEX_CNT_RX_DROP_KEY];
  assign alarm_set[KD_KEX_AL_UNDERRUN] = counted[KD_KEX_CNT_UNDERRUN];
  assign alarm_set[KD_KEX_AL_ECC_SINGLE] = counted[KD_KEX_CNT_ECC_CORR];
  assign alarm_set[KD_KEX_AL_ECC_DOUBLE] = counted[KD_KEX_CNT_ECC_UNCORR];
  assign alarm_set[KD_KEX_AL_REFUSED] = counted[KD_KEX_CNT_REFUSED];
  assign alarm_set[KD_KEX_AL_TX_LOST] = counted[KD_KEX_CNT_TX_LOST];

endmodule
