// Miter of the channel slots and a mutated copy, on the environment of the slot proof
module kd_fv_kex_slots_pair (
    input wire        clk,
    input wire        rst_n_in,
    input wire        zero_cmd,
    input wire        zero_end,
    input wire        apb_send,
    input wire        apb_txd,
    input wire        apb_rxd,
    input wire        apb_release,
    input wire [31:0] apb_wdata,
    input wire [ 8:0] send_len,
    input wire [ 7:0] send_type,
    input wire [63:0] send_seq,
    input wire        inj_tag,
    input wire        tx_load_in,
    input wire        rx_load_pend,
    input wire        txm_gnt,
    input wire        rxm_gnt,
    input wire        rxm_rvalid,
    input wire        rxm_rdouble,
    input wire        frame_start,
    input wire        frame_wire,
    input wire        frame_close,
    input wire        frame_abandon,
    input wire        frame_lost,
    input wire        frame_ecc,
    input wire        frame_sent,
    input wire        frame_close_lost,
    input wire        store_begin,
    input wire        store_close,
    input wire        store_cut,
    input wire        engine_done,
    input wire [ 1:0] engine_result,
    input wire [ 8:0] hdr_length
);

  `include "kd_kex.vh"

  localparam SLOTS = KD_KEX_SLOTS_N;
  localparam SW = KD_KEX_SLOT_W;

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  wire rst_n = started_q && rst_n_in;

  // zeroize: the command, then a sweep of any length
  reg  zero_busy_q;
  wire stop = zero_cmd || zero_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_busy_q <= 1'b0;
    end else if (zero_cmd) begin
      zero_busy_q <= 1'b1;
    end else if (zero_end) begin
      zero_busy_q <= 1'b0;
    end
  end

  wire         send_acc = apb_send;
  wire         txd_acc = apb_txd;
  wire         rxd_acc = apb_rxd;
  wire         release_acc = apb_release;

  wire         next_valid;
  wire [SW-1:0] next_slot;
  wire         slot_free;
  wire [SW-1:0] slot_pick;
  wire         job_start;
  wire [  1:0] job_kind;
  wire         job_dir;
  wire [SW-1:0] job_slot;
  wire         engine_idle;
  wire         txm_req;
  wire [  7:0] txm_row;
  wire         rxm_req;
  wire [  7:0] rxm_row;
  wire         fill_valid;
  wire [SW-1:0] fill_slot;
  wire [  6:0] fill_words;
  wire         tx_busy;
  wire         rd_valid;
  wire         rd_ready;
  wire [ 11:0] tx_states;
  wire [ 11:0] rx_states;
  wire         ev_rx_accepted;

  // Key loads as the key unit gives them. A transmit load is refused while a message is
  // committed or the last load's hash key is still due, and sends need a valid key.
  wire         hkey_done_tx;
  reg          tx_key_busy_q;
  reg          tx_key_valid_q;
  wire         tx_load = tx_load_in && !tx_busy && !tx_key_busy_q && !zero_busy_q;
  wire         rx_apply = rx_load_pend && engine_idle && !stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_key_busy_q  <= 1'b0;
      tx_key_valid_q <= 1'b0;
    end else if (stop) begin
      tx_key_busy_q  <= 1'b0;
      tx_key_valid_q <= 1'b0;
    end else if (tx_load) begin
      tx_key_busy_q  <= 1'b1;
      tx_key_valid_q <= 1'b0;
    end else if (hkey_done_tx) begin
      tx_key_busy_q  <= 1'b0;
      tx_key_valid_q <= 1'b1;
    end
  end

  // Framer: takes the head of the ready order, puts it on the wire, then closes it, loses it on a
  // line stop or drops it on a double error. A message not yet on the wire may be given up and
  // started again. The closing flag waits until the crossing takes it or the line stops.
  reg          frame_active_q;
  reg          frame_wired_q;
  reg [SW-1:0] cur_slot;
  reg          closing_q;
  reg [SW-1:0] close_slot;

  wire         msg_wire = frame_wire && frame_active_q && !frame_wired_q && !stop;
  wire         msg_lost = frame_lost && frame_active_q && frame_wired_q;
  wire         msg_ecc = frame_ecc && frame_active_q && frame_wired_q && !msg_lost && !stop;
  wire         frame_closed = frame_close && frame_active_q && frame_wired_q && !closing_q &&
      !msg_lost && !msg_ecc && !stop;
  wire         msg_sent = frame_sent && closing_q;
  wire         close_lost = frame_close_lost && closing_q && !msg_sent;
  wire         frame_begin = frame_start && !frame_active_q && next_valid && !stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      frame_wired_q  <= 1'b0;
      cur_slot       <= {SW{1'b0}};
      closing_q      <= 1'b0;
      close_slot     <= {SW{1'b0}};
    end else if (stop) begin
      frame_active_q <= 1'b0;
      frame_wired_q  <= 1'b0;
      closing_q      <= 1'b0;
    end else begin
      if (frame_begin) begin
        frame_active_q <= 1'b1;
        frame_wired_q  <= 1'b0;
        cur_slot       <= next_slot;
      end else if (msg_lost || msg_ecc || frame_closed ||
                   (frame_abandon && frame_active_q && !frame_wired_q && !msg_wire)) begin
        frame_active_q <= 1'b0;
        frame_wired_q  <= 1'b0;
      end else if (msg_wire) begin
        frame_wired_q <= 1'b1;
      end
      if (frame_closed) begin
        closing_q  <= 1'b1;
        close_slot <= cur_slot;
      end else if (msg_sent || close_lost) begin
        closing_q <= 1'b0;
      end
    end
  end

  // Deframer: a frame takes the lowest free slot at its first byte and ends with a close that
  // passes the checks or a drop. A receive load or a zeroize ends it as a drop.
  // A frame that passes holds at least 33 bytes, one a cycle, so we let it close no sooner than
  // 7 cycles after its start.
  reg          storing_q;
  reg [SW-1:0] store_slot;
  reg [   2:0] store_age_q;
  wire         kill = rx_apply || zero_cmd;
  wire         store_start = store_begin && !storing_q && slot_free && !stop;
  wire         close_ok = store_close && storing_q && store_age_q == 3'd7 && !kill;
  wire         store_drop = storing_q && !close_ok && (kill || store_cut);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      storing_q   <= 1'b0;
      store_slot  <= {SW{1'b0}};
      store_age_q <= 3'd0;
    end else if (store_start) begin
      storing_q   <= 1'b1;
      store_slot  <= slot_pick;
      store_age_q <= 3'd0;
    end else if (close_ok || store_drop) begin
      storing_q <= 1'b0;
    end else if (store_age_q != 3'd7) begin
      store_age_q <= store_age_q + 3'd1;
    end
  end

  // Engine: one job from its start to its done, stopped by a zeroize
  reg  engine_run_q;
  wire job_busy = engine_run_q;
  wire job_done = engine_done && engine_run_q && !stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_run_q <= 1'b0;
    end else if (stop || job_done) begin
      engine_run_q <= 1'b0;
    end else if (job_start) begin
      engine_run_q <= 1'b1;
    end
  end

  // outputs of both copies
  wire g_hkey_done_tx;
  wire m_hkey_done_tx;
  wire g_hkey_done_rx;
  wire m_hkey_done_rx;
  wire g_next_valid;
  wire m_next_valid;
  wire [KD_KEX_SLOT_W-1:0] g_next_slot;
  wire [KD_KEX_SLOT_W-1:0] m_next_slot;
  wire [7:0] g_cur_type;
  wire [7:0] m_cur_type;
  wire [KD_KEX_LEN_W-1:0] g_cur_len;
  wire [KD_KEX_LEN_W-1:0] m_cur_len;
  wire [KD_KEX_SEQ_W-1:0] g_cur_seq;
  wire [KD_KEX_SEQ_W-1:0] m_cur_seq;
  wire [KD_KEX_BLK_W-1:0] g_cur_tag;
  wire [KD_KEX_BLK_W-1:0] m_cur_tag;
  wire g_slot_free;
  wire m_slot_free;
  wire [KD_KEX_SLOT_W-1:0] g_slot_pick;
  wire [KD_KEX_SLOT_W-1:0] m_slot_pick;
  wire [KD_KEX_SEQ_W-1:0] g_filter_max;
  wire [KD_KEX_SEQ_W-1:0] m_filter_max;
  wire g_job_start;
  wire m_job_start;
  wire [KD_KEX_JOB_W-1:0] g_job_kind;
  wire [KD_KEX_JOB_W-1:0] m_job_kind;
  wire g_job_dir;
  wire m_job_dir;
  wire [KD_KEX_SLOT_W-1:0] g_job_slot;
  wire [KD_KEX_SLOT_W-1:0] m_job_slot;
  wire [7:0] g_job_type;
  wire [7:0] m_job_type;
  wire [KD_KEX_LEN_W-1:0] g_job_len;
  wire [KD_KEX_LEN_W-1:0] m_job_len;
  wire [KD_KEX_SEQ_W-1:0] g_job_seq;
  wire [KD_KEX_SEQ_W-1:0] m_job_seq;
  wire [KD_KEX_BLK_W-1:0] g_job_tag;
  wire [KD_KEX_BLK_W-1:0] m_job_tag;
  wire g_engine_idle;
  wire m_engine_idle;
  wire g_engine_busy;
  wire m_engine_busy;
  wire g_txm_req;
  wire m_txm_req;
  wire [KD_KEX_ROW_W-1:0] g_txm_row;
  wire [KD_KEX_ROW_W-1:0] m_txm_row;
  wire [31:0] g_txm_wdata;
  wire [31:0] m_txm_wdata;
  wire g_rxm_req;
  wire m_rxm_req;
  wire [KD_KEX_ROW_W-1:0] g_rxm_row;
  wire [KD_KEX_ROW_W-1:0] m_rxm_row;
  wire g_fill_valid;
  wire m_fill_valid;
  wire [KD_KEX_SLOT_W-1:0] g_fill_slot;
  wire [KD_KEX_SLOT_W-1:0] m_fill_slot;
  wire [KD_KEX_WORD_W:0] g_fill_words;
  wire [KD_KEX_WORD_W:0] m_fill_words;
  wire g_tx_busy;
  wire m_tx_busy;
  wire [2:0] g_tx_committed;
  wire [2:0] m_tx_committed;
  wire g_rd_valid;
  wire m_rd_valid;
  wire [2:0] g_rx_count;
  wire [2:0] m_rx_count;
  wire g_rd_damaged;
  wire m_rd_damaged;
  wire [7:0] g_rd_type;
  wire [7:0] m_rd_type;
  wire [KD_KEX_LEN_W-1:0] g_rd_len;
  wire [KD_KEX_LEN_W-1:0] m_rd_len;
  wire [KD_KEX_SEQ_W-1:0] g_rd_seq;
  wire [KD_KEX_SEQ_W-1:0] m_rd_seq;
  wire [31:0] g_rd_word;
  wire [31:0] m_rd_word;
  wire g_rd_ready;
  wire m_rd_ready;
  wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] g_tx_states;
  wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] m_tx_states;
  wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] g_rx_states;
  wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] m_rx_states;
  wire g_ev_tx_freed;
  wire m_ev_tx_freed;
  wire [2:0] g_ev_tx_lost;
  wire [2:0] m_ev_tx_lost;
  wire [1:0] g_ev_tx_ecc;
  wire [1:0] m_ev_tx_ecc;
  wire g_ev_rx_accepted;
  wire m_ev_rx_accepted;
  wire g_ev_tag;
  wire m_ev_tag;
  wire g_ev_replay;
  wire m_ev_replay;
  wire g_ev_rx_ecc;
  wire m_ev_rx_ecc;
  wire [2:0] g_ev_rx_key;
  wire [2:0] m_ev_rx_key;

  assign hkey_done_tx = g_hkey_done_tx;
  assign next_valid = g_next_valid;
  assign next_slot = g_next_slot;
  assign slot_free = g_slot_free;
  assign slot_pick = g_slot_pick;
  assign job_start = g_job_start;
  assign job_kind = g_job_kind;
  assign job_dir = g_job_dir;
  assign job_slot = g_job_slot;
  assign engine_idle = g_engine_idle;
  assign txm_req = g_txm_req;
  assign txm_row = g_txm_row;
  assign rxm_req = g_rxm_req;
  assign rxm_row = g_rxm_row;
  assign fill_valid = g_fill_valid;
  assign fill_slot = g_fill_slot;
  assign fill_words = g_fill_words;
  assign tx_busy = g_tx_busy;
  assign rd_valid = g_rd_valid;
  assign rd_ready = g_rd_ready;
  assign tx_states = g_tx_states;
  assign rx_states = g_rx_states;
  assign ev_rx_accepted = g_ev_rx_accepted;

  kd_kex_slots u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stop          (stop),
      .zero_start    (zero_cmd),
      .send_acc      (send_acc),
      .send_len      (send_len),
      .send_type     (send_type),
      .send_seq      (send_seq),
      .txd_acc       (txd_acc),
      .txd_data      (apb_wdata),
      .rxd_acc       (rxd_acc),
      .release_acc   (release_acc),
      .inj_tag       (inj_tag),
      .tx_load       (tx_load),
      .rx_apply      (rx_apply),
      .rx_load_pend  (rx_load_pend),
      .rx_floor      (64'd0),
      .hkey_done_tx  (g_hkey_done_tx),
      .hkey_done_rx  (g_hkey_done_rx),
      .next_valid    (g_next_valid),
      .next_slot     (g_next_slot),
      .cur_slot      (cur_slot),
      .cur_type      (g_cur_type),
      .cur_len       (g_cur_len),
      .cur_seq       (g_cur_seq),
      .cur_tag       (g_cur_tag),
      .msg_wire      (msg_wire),
      .msg_ecc       (msg_ecc),
      .msg_lost      (msg_lost),
      .msg_sent      (msg_sent),
      .close_slot    (close_slot),
      .close_lost    (close_lost),
      .slot_free     (g_slot_free),
      .slot_pick     (g_slot_pick),
      .filter_max    (g_filter_max),
      .store_start   (store_start),
      .store_slot    (store_slot),
      .store_drop    (store_drop),
      .close_ok      (close_ok),
      .hdr_type      (8'd0),
      .hdr_len       (hdr_length),
      .hdr_seq       (64'd0),
      .hdr_tag       (128'd0),
      .job_start     (g_job_start),
      .job_kind      (g_job_kind),
      .job_dir       (g_job_dir),
      .job_slot      (g_job_slot),
      .job_type      (g_job_type),
      .job_len       (g_job_len),
      .job_seq       (g_job_seq),
      .job_tag       (g_job_tag),
      .job_busy      (job_busy),
      .job_done      (job_done),
      .job_result    (engine_result),
      .job_out       (128'd0),
      .engine_idle   (g_engine_idle),
      .engine_busy   (g_engine_busy),
      .txm_req       (g_txm_req),
      .txm_row       (g_txm_row),
      .txm_wdata     (g_txm_wdata),
      .txm_gnt       (txm_gnt),
      .rxm_req       (g_rxm_req),
      .rxm_row       (g_rxm_row),
      .rxm_gnt       (rxm_gnt),
      .rxm_rvalid    (rxm_rvalid),
      .rxm_rdata     (32'd0),
      .rxm_rdouble   (rxm_rdouble),
      .fill_valid    (g_fill_valid),
      .fill_slot     (g_fill_slot),
      .fill_words    (g_fill_words),
      .tx_busy       (g_tx_busy),
      .tx_committed  (g_tx_committed),
      .rd_valid      (g_rd_valid),
      .rx_count      (g_rx_count),
      .rd_damaged    (g_rd_damaged),
      .rd_type       (g_rd_type),
      .rd_len        (g_rd_len),
      .rd_seq        (g_rd_seq),
      .rd_word       (g_rd_word),
      .rd_ready      (g_rd_ready),
      .tx_states     (g_tx_states),
      .rx_states     (g_rx_states),
      .ev_tx_freed   (g_ev_tx_freed),
      .ev_tx_lost    (g_ev_tx_lost),
      .ev_tx_ecc     (g_ev_tx_ecc),
      .ev_rx_accepted(g_ev_rx_accepted),
      .ev_tag        (g_ev_tag),
      .ev_replay     (g_ev_replay),
      .ev_rx_ecc     (g_ev_rx_ecc),
      .ev_rx_key     (g_ev_rx_key)
  );

  kd_kex_slots_mut u_mut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stop          (stop),
      .zero_start    (zero_cmd),
      .send_acc      (send_acc),
      .send_len      (send_len),
      .send_type     (send_type),
      .send_seq      (send_seq),
      .txd_acc       (txd_acc),
      .txd_data      (apb_wdata),
      .rxd_acc       (rxd_acc),
      .release_acc   (release_acc),
      .inj_tag       (inj_tag),
      .tx_load       (tx_load),
      .rx_apply      (rx_apply),
      .rx_load_pend  (rx_load_pend),
      .rx_floor      (64'd0),
      .hkey_done_tx  (m_hkey_done_tx),
      .hkey_done_rx  (m_hkey_done_rx),
      .next_valid    (m_next_valid),
      .next_slot     (m_next_slot),
      .cur_slot      (cur_slot),
      .cur_type      (m_cur_type),
      .cur_len       (m_cur_len),
      .cur_seq       (m_cur_seq),
      .cur_tag       (m_cur_tag),
      .msg_wire      (msg_wire),
      .msg_ecc       (msg_ecc),
      .msg_lost      (msg_lost),
      .msg_sent      (msg_sent),
      .close_slot    (close_slot),
      .close_lost    (close_lost),
      .slot_free     (m_slot_free),
      .slot_pick     (m_slot_pick),
      .filter_max    (m_filter_max),
      .store_start   (store_start),
      .store_slot    (store_slot),
      .store_drop    (store_drop),
      .close_ok      (close_ok),
      .hdr_type      (8'd0),
      .hdr_len       (hdr_length),
      .hdr_seq       (64'd0),
      .hdr_tag       (128'd0),
      .job_start     (m_job_start),
      .job_kind      (m_job_kind),
      .job_dir       (m_job_dir),
      .job_slot      (m_job_slot),
      .job_type      (m_job_type),
      .job_len       (m_job_len),
      .job_seq       (m_job_seq),
      .job_tag       (m_job_tag),
      .job_busy      (job_busy),
      .job_done      (job_done),
      .job_result    (engine_result),
      .job_out       (128'd0),
      .engine_idle   (m_engine_idle),
      .engine_busy   (m_engine_busy),
      .txm_req       (m_txm_req),
      .txm_row       (m_txm_row),
      .txm_wdata     (m_txm_wdata),
      .txm_gnt       (txm_gnt),
      .rxm_req       (m_rxm_req),
      .rxm_row       (m_rxm_row),
      .rxm_gnt       (rxm_gnt),
      .rxm_rvalid    (rxm_rvalid),
      .rxm_rdata     (32'd0),
      .rxm_rdouble   (rxm_rdouble),
      .fill_valid    (m_fill_valid),
      .fill_slot     (m_fill_slot),
      .fill_words    (m_fill_words),
      .tx_busy       (m_tx_busy),
      .tx_committed  (m_tx_committed),
      .rd_valid      (m_rd_valid),
      .rx_count      (m_rx_count),
      .rd_damaged    (m_rd_damaged),
      .rd_type       (m_rd_type),
      .rd_len        (m_rd_len),
      .rd_seq        (m_rd_seq),
      .rd_word       (m_rd_word),
      .rd_ready      (m_rd_ready),
      .tx_states     (m_tx_states),
      .rx_states     (m_rx_states),
      .ev_tx_freed   (m_ev_tx_freed),
      .ev_tx_lost    (m_ev_tx_lost),
      .ev_tx_ecc     (m_ev_tx_ecc),
      .ev_rx_accepted(m_ev_rx_accepted),
      .ev_tag        (m_ev_tag),
      .ev_replay     (m_ev_replay),
      .ev_rx_ecc     (m_ev_rx_ecc),
      .ev_rx_key     (m_ev_rx_key)
  );

  // APB: one accepted access at a time and never two in adjacent cycles, each only where the
  // register checks let it through
  reg apb_last_q;
  reg txm_wait_q;
  wire apb_any = send_acc || txd_acc || rxd_acc || release_acc;

  always @(posedge clk) begin
    apb_last_q <= apb_any;
    txm_wait_q <= txm_req && !txm_gnt;
  end

  always @* begin
    assume ({3'd0, send_acc} + {3'd0, txd_acc} + {3'd0, rxd_acc} + {3'd0, release_acc} <= 4'd1);
    if (started_q) assume (!(apb_any && apb_last_q));
    assume (!send_acc || (fill_valid && tx_key_valid_q && !tx_key_busy_q && !zero_busy_q));
    assume (!txd_acc || (fill_valid && fill_words != KD_KEX_SLOT_ROWS && !zero_busy_q));
    assume (!rxd_acc || rd_valid);
    assume (!release_acc || rd_valid);
    // the framer takes the port at most once in a row, so a data write waits one cycle at most
    if (started_q) assume (!(txm_req && !txm_gnt && txm_wait_q));
  end

  // slot states, this cycle and the last
  reg  [KD_KEX_STATE_W-1:0] tx_state     [0:SLOTS-1];
  reg  [KD_KEX_STATE_W-1:0] rx_state     [0:SLOTS-1];
  reg  [KD_KEX_STATE_W-1:0] tx_before_q  [0:SLOTS-1];
  reg  [KD_KEX_STATE_W-1:0] rx_before_q  [0:SLOTS-1];
  reg                       stop_before_q;
  reg                       checked_q;
  integer                   slot;
  integer                   other;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      tx_state[slot] = tx_states[KD_KEX_STATE_W*slot+:KD_KEX_STATE_W];
      rx_state[slot] = rx_states[KD_KEX_STATE_W*slot+:KD_KEX_STATE_W];
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      tx_before_q[slot] <= tx_state[slot];
      rx_before_q[slot] <= rx_state[slot];
    end
    stop_before_q <= stop;
    checked_q     <= rst_n;
  end

  // A slot freed in a cycle can be taken as the fill slot in the same cycle, so QUEUED and WIRE
  // may go straight to FILL. A receive job that passes while no message is ready can make its
  // slot the read slot in the same cycle, so QUEUED may go straight to READ.
  function automatic tx_step_ok(input [2:0] last, input [2:0] next, input stopped);
    if (stopped) tx_step_ok = (next == KD_KEX_TX_FREE);
    else if (last == next) tx_step_ok = 1'b1;
    else begin
      case (last)
        KD_KEX_TX_FREE: tx_step_ok = (next == KD_KEX_TX_FILL);
        KD_KEX_TX_FILL: tx_step_ok = (next == KD_KEX_TX_QUEUED);
        KD_KEX_TX_QUEUED:
        tx_step_ok = (next == KD_KEX_TX_READY) || (next == KD_KEX_TX_FREE) ||
            (next == KD_KEX_TX_FILL);
        KD_KEX_TX_READY: tx_step_ok = (next == KD_KEX_TX_WIRE);
        KD_KEX_TX_WIRE: tx_step_ok = (next == KD_KEX_TX_FREE) || (next == KD_KEX_TX_FILL);
        default: tx_step_ok = 1'b0;
      endcase
    end
  endfunction

  function automatic rx_step_ok(input [2:0] last, input [2:0] next, input stopped);
    if (stopped) rx_step_ok = (next == KD_KEX_RX_FREE);
    else if (last == next) rx_step_ok = 1'b1;
    else begin
      case (last)
        KD_KEX_RX_FREE: rx_step_ok = (next == KD_KEX_RX_STORE);
        KD_KEX_RX_STORE: rx_step_ok = (next == KD_KEX_RX_QUEUED) || (next == KD_KEX_RX_FREE);
        KD_KEX_RX_QUEUED:
        rx_step_ok = (next == KD_KEX_RX_READY) || (next == KD_KEX_RX_FREE) ||
            (next == KD_KEX_RX_READ);
        KD_KEX_RX_READY: rx_step_ok = (next == KD_KEX_RX_READ);
        KD_KEX_RX_READ: rx_step_ok = (next == KD_KEX_RX_FREE);
        default: rx_step_ok = 1'b0;
      endcase
    end
  endfunction

  // send and close order: older[i][j] is set when slot i was committed last slot j
  reg [SLOTS-1:0] tx_older_q[0:SLOTS-1];
  reg [SLOTS-1:0] rx_older_q[0:SLOTS-1];
  reg [SLOTS-1:0] tx_committed;
  reg [SLOTS-1:0] tx_waiting;
  reg [SLOTS-1:0] tx_ready;
  reg [SLOTS-1:0] rx_held;
  reg [SLOTS-1:0] rx_queued;
  reg [SLOTS-1:0] rx_ready;
  reg [SLOTS-1:0] tx_fill;
  reg [SLOTS-1:0] rx_read;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      tx_fill[slot]      = tx_state[slot] == KD_KEX_TX_FILL;
      tx_waiting[slot]   = tx_state[slot] == KD_KEX_TX_QUEUED || tx_state[slot] == KD_KEX_TX_READY;
      tx_ready[slot]     = tx_state[slot] == KD_KEX_TX_READY;
      tx_committed[slot] = tx_waiting[slot] || tx_state[slot] == KD_KEX_TX_WIRE;
      rx_queued[slot]    = rx_state[slot] == KD_KEX_RX_QUEUED;
      rx_ready[slot]     = rx_state[slot] == KD_KEX_RX_READY;
      rx_read[slot]      = rx_state[slot] == KD_KEX_RX_READ;
      rx_held[slot]      = rx_queued[slot] || rx_ready[slot] || rx_read[slot];
    end
  end

  always @(posedge clk) begin
    if (rst_n && !stop && send_acc) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        tx_older_q[other][fill_slot] <= tx_committed[other];
        tx_older_q[fill_slot][other] <= 1'b0;
      end
    end
    if (rst_n && close_ok) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        rx_older_q[other][store_slot] <= rx_held[other];
        rx_older_q[store_slot][other] <= 1'b0;
      end
    end
  end

  // order checks of this cycle
  reg wire_in_order;
  reg ready_in_order;
  reg read_in_order;
  reg tx_fifo_ok;
  reg rx_fifo_ok;
  reg [2:0] tx_ready_count;
  reg [2:0] rx_ready_count;
  reg [SLOTS-1:0] listed;

  always @* begin
    wire_in_order = 1'b1;
    if (msg_wire) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other != cur_slot && tx_waiting[other] && tx_older_q[other][cur_slot]) wire_in_order = 1'b0;
      end
    end

    ready_in_order = 1'b1;
    if (ev_rx_accepted) begin
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other != job_slot && rx_queued[other] && rx_older_q[other][job_slot]) ready_in_order = 1'b0;
      end
    end

    // a slot that becomes the read slot is older than every other ready slot
    read_in_order = 1'b1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (checked_q && rx_read[slot] && rx_before_q[slot] != KD_KEX_RX_READ) begin
        for (other = 0; other < SLOTS; other = other + 1) begin
          if (other != slot && rx_before_q[other] == KD_KEX_RX_READY && rx_older_q[other][slot])
            read_in_order = 1'b0;
        end
      end
    end

    // The ready orders list exactly the READY slots, each once, oldest first
    tx_ready_count = 3'd0;
    rx_ready_count = 3'd0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      tx_ready_count = tx_ready_count + {2'd0, tx_ready[slot]};
      rx_ready_count = rx_ready_count + {2'd0, rx_ready[slot]};
    end

    tx_fifo_ok = u_dut.tx_order_count == tx_ready_count;
    listed = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot < u_dut.tx_order_count) begin
        if (!tx_ready[u_dut.tx_order[slot]] || listed[u_dut.tx_order[slot]]) tx_fifo_ok = 1'b0;
        listed[u_dut.tx_order[slot]] = 1'b1;
        for (other = slot + 1; other < SLOTS; other = other + 1) begin
          if (other < u_dut.tx_order_count &&
              !tx_older_q[u_dut.tx_order[slot]][u_dut.tx_order[other]])
            tx_fifo_ok = 1'b0;
        end
      end
    end

    rx_fifo_ok = u_dut.rx_order_count == rx_ready_count;
    listed = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot < u_dut.rx_order_count) begin
        if (!rx_ready[u_dut.rx_order[slot]] || listed[u_dut.rx_order[slot]]) rx_fifo_ok = 1'b0;
        listed[u_dut.rx_order[slot]] = 1'b1;
        for (other = slot + 1; other < SLOTS; other = other + 1) begin
          if (other < u_dut.rx_order_count &&
              !rx_older_q[u_dut.rx_order[slot]][u_dut.rx_order[other]])
            rx_fifo_ok = 1'b0;
        end
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_step
      always @* begin
        if (rst_n && checked_q) begin
          a_tx_step : assert (tx_step_ok(tx_before_q[index], tx_state[index], stop_before_q));
          a_rx_step : assert (rx_step_ok(rx_before_q[index], rx_state[index], stop_before_q));
        end
      end
    end
  endgenerate

  // A new fill slot is the lowest free slot, counting one freed in the same cycle. A new store slot
  // is the lowest slot that was free before the cycle.
  reg fill_lowest;
  reg store_lowest;
  reg fill_missing;

  always @* begin
    fill_lowest  = 1'b1;
    store_lowest = 1'b1;
    fill_missing = !stop_before_q;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (tx_before_q[slot] == KD_KEX_TX_FILL) fill_missing = 1'b0;
      for (other = 0; other < slot; other = other + 1) begin
        if (tx_fill[slot] && tx_before_q[slot] != KD_KEX_TX_FILL && tx_state[other] == KD_KEX_TX_FREE)
          fill_lowest = 1'b0;
        if (rx_state[slot] == KD_KEX_RX_STORE && rx_before_q[slot] != KD_KEX_RX_STORE &&
            rx_before_q[other] == KD_KEX_RX_FREE)
          store_lowest = 1'b0;
      end
    end
    if (fill_missing) begin
      fill_missing = 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (tx_before_q[slot] == KD_KEX_TX_FREE) fill_missing = 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n && checked_q) begin
      a_fill_lowest : assert (fill_lowest);
      a_fill_taken : assert (!fill_missing || fill_valid);
      a_store_lowest : assert (store_lowest);
    end
    if (rst_n) begin
      a_queue_room : assert (!(u_dut.push && !stop && u_dut.queue_full));
    end
  end

  wire [2:0] fill_count = {2'd0, tx_fill[0]} + {2'd0, tx_fill[1]} + {2'd0, tx_fill[2]} +
      {2'd0, tx_fill[3]};
  wire [2:0] read_count = {2'd0, rx_read[0]} + {2'd0, rx_read[1]} + {2'd0, rx_read[2]} +
      {2'd0, rx_read[3]};

  always @* begin
    if (rst_n) begin
      a_one_fill : assert (fill_count <= 3'd1);
      a_fill_slot : assert (fill_valid == (fill_count != 3'd0) && (!fill_valid || tx_fill[fill_slot]));
      a_one_read : assert (read_count <= 3'd1);
      a_read_slot : assert (rd_valid == (read_count != 3'd0) && (!rd_valid || rx_read[u_dut.rd_slot]));
      a_wire_in_order : assert (wire_in_order);
      a_ready_in_order : assert (ready_in_order);
      a_read_in_order : assert (read_in_order);
      a_tx_order_fifo : assert (tx_fifo_ok);
      a_rx_order_fifo : assert (rx_fifo_ok);
      a_write_fill_slot :
      assert (!(txm_req && txm_gnt) ||
              (fill_valid && txm_row[7:KD_KEX_WORD_W] == fill_slot && tx_fill[fill_slot]));
    end
  end

  // Helper invariants for the induction, each proved with the rest. Every QUEUED slot has exactly
  // one job waiting, queued or running, and jobs stand in commit order. The framer, deframer and
  // read port point at slots in the states they expect.
  localparam DEPTH = KD_KEX_QUEUE;

  reg [3:0] tx_jobs [0:SLOTS-1];
  reg [3:0] rx_jobs [0:SLOTS-1];
  reg [3:0] tx_place [0:SLOTS-1];
  reg [3:0] rx_place [0:SLOTS-1];
  reg       queue_ok;
  reg       jobs_ok;
  reg       rank_ok;
  reg [KD_KEX_ENTRY_W-1:0] entry;
  reg [2:0] wire_count;
  reg [2:0] store_count;
  reg [3:0] dead_count;
  reg [3:0] rx_entries;
  reg [3:0] hkey_jobs;

  always @* begin
    queue_ok   = u_dut.u_queue.count <= DEPTH;
    dead_count = 4'd0;
    rx_entries = 4'd0;
    hkey_jobs  = {3'd0, u_dut.pend_hkey_tx};
    if (u_dut.run_valid && u_dut.run_entry[4:2] == {KD_KEX_JOB_HKEY, 1'b0}) hkey_jobs = hkey_jobs + 4'd1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      tx_jobs[slot]  = 4'd0;
      rx_jobs[slot]  = 4'd0;
      tx_place[slot] = 4'd15;
      rx_place[slot] = 4'd15;
    end

    if (u_dut.run_valid) begin
      entry = u_dut.run_entry;
      if (entry[4:3] == KD_KEX_JOB_TX) begin
        tx_jobs[entry[1:0]]  = tx_jobs[entry[1:0]] + 3'd1;
        tx_place[entry[1:0]] = 4'd0;
      end
      if (entry[4:3] == KD_KEX_JOB_RX) begin
        rx_jobs[entry[1:0]]  = rx_jobs[entry[1:0]] + 3'd1;
        rx_place[entry[1:0]] = 4'd0;
      end
      if (entry[4:3] == 2'd3 || entry[2] != (entry[4:3] == KD_KEX_JOB_RX || entry[4:3] == KD_KEX_JOB_HKEY && entry[2]))
        queue_ok = 1'b0;
    end

    for (other = 0; other < DEPTH; other = other + 1) begin
      entry = u_dut.u_queue.entry[other];
      if (other >= u_dut.u_queue.count && u_dut.u_queue.live[other]) queue_ok = 1'b0;
      if (other < u_dut.u_queue.count) begin
        if (entry[4:3] == 2'd3 || entry[2] != (entry[4:3] == KD_KEX_JOB_RX)) queue_ok = 1'b0;
        if (entry[4:3] == KD_KEX_JOB_HKEY && entry[1:0] != 2'd0) queue_ok = 1'b0;
        if (!u_dut.u_queue.live[other]) dead_count = dead_count + 4'd1;
        if (!u_dut.u_queue.live[other] && entry[4:3] != KD_KEX_JOB_RX) queue_ok = 1'b0;
        if (u_dut.u_queue.live[other] && entry[4:3] == KD_KEX_JOB_RX) rx_entries = rx_entries + 4'd1;
        if (u_dut.u_queue.live[other] && entry[4:3] == KD_KEX_JOB_HKEY) hkey_jobs = hkey_jobs + 4'd1;
        if (u_dut.u_queue.live[other] && entry[4:3] == KD_KEX_JOB_TX) begin
          tx_jobs[entry[1:0]]  = tx_jobs[entry[1:0]] + 3'd1;
          tx_place[entry[1:0]] = other + 1;
        end
        if (u_dut.u_queue.live[other] && entry[4:3] == KD_KEX_JOB_RX) begin
          rx_jobs[entry[1:0]]  = rx_jobs[entry[1:0]] + 3'd1;
          rx_place[entry[1:0]] = other + 1;
        end
      end
    end

    if (u_dut.pend_tx) begin
      tx_jobs[u_dut.pend_tx_slot]  = tx_jobs[u_dut.pend_tx_slot] + 4'd1;
      tx_place[u_dut.pend_tx_slot] = 4'd14;
    end
    if (u_dut.pend_rx) begin
      rx_jobs[u_dut.pend_rx_slot]  = rx_jobs[u_dut.pend_rx_slot] + 4'd1;
      rx_place[u_dut.pend_rx_slot] = 4'd14;
    end

    jobs_ok = 1'b1;
    rank_ok = 1'b1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (tx_state[slot] > KD_KEX_TX_WIRE || rx_state[slot] > KD_KEX_RX_READ) jobs_ok = 1'b0;
      if (tx_jobs[slot] != {3'd0, tx_state[slot] == KD_KEX_TX_QUEUED}) jobs_ok = 1'b0;
      if (rx_jobs[slot] != {3'd0, rx_queued[slot]}) jobs_ok = 1'b0;
      for (other = 0; other < SLOTS; other = other + 1) begin
        if (other != slot) begin
          if (tx_committed[slot] && tx_committed[other] &&
              tx_older_q[slot][other] == tx_older_q[other][slot])
            rank_ok = 1'b0;
          if (rx_held[slot] && rx_held[other] && rx_older_q[slot][other] == rx_older_q[other][slot])
            rank_ok = 1'b0;
          if (tx_state[slot] == KD_KEX_TX_QUEUED && tx_state[other] == KD_KEX_TX_QUEUED &&
              tx_place[slot] < tx_place[other] && !tx_older_q[slot][other])
            rank_ok = 1'b0;
          if (rx_queued[slot] && rx_queued[other] && rx_place[slot] < rx_place[other] &&
              !rx_older_q[slot][other])
            rank_ok = 1'b0;
          if ((tx_ready[slot] || tx_state[slot] == KD_KEX_TX_WIRE) &&
              tx_state[other] == KD_KEX_TX_QUEUED && !tx_older_q[slot][other])
            rank_ok = 1'b0;
          if ((rx_ready[slot] || rx_read[slot]) && rx_queued[other] && !rx_older_q[slot][other])
            rank_ok = 1'b0;
          if (rx_read[slot] && rx_ready[other] && !rx_older_q[slot][other]) rank_ok = 1'b0;
        end
      end
    end

    wire_count  = 3'd0;
    store_count = 3'd0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      wire_count  = wire_count + {2'd0, tx_state[slot] == KD_KEX_TX_WIRE};
      store_count = store_count + {2'd0, rx_state[slot] == KD_KEX_RX_STORE};
    end
  end

  always @* begin
    if (rst_n) begin
      h_queue : assert (queue_ok);
      h_jobs : assert (jobs_ok);
      h_rank : assert (rank_ok);
      // Entries dropped by a receive load leave one a cycle, sooner than a new frame can close, so
      // they never meet a live receive entry and the queue never fills.
      h_dead :
      assert (dead_count <= 4'd4 && (dead_count == 4'd0 ||
              (!u_dut.pend_rx && rx_entries == 4'd0 &&
               (!storing_q || {1'b0, store_age_q} + dead_count < 4'd8))));
      h_hkey : assert (hkey_jobs == {3'd0, tx_key_busy_q});
      h_engine : assert (engine_run_q == u_dut.run_valid);
      h_frame :
      assert (!frame_active_q ||
              (frame_wired_q ? tx_state[cur_slot] == KD_KEX_TX_WIRE :
               (tx_ready[cur_slot] && u_dut.tx_order_count != 3'd0 && u_dut.tx_order[0] == cur_slot)));
      h_closing :
      assert (!closing_q || (tx_state[close_slot] == KD_KEX_TX_WIRE &&
                             !(frame_active_q && frame_wired_q && cur_slot == close_slot)));
      h_wire_count :
      assert (wire_count == {2'd0, frame_active_q && frame_wired_q} + {2'd0, closing_q});
      h_store : assert (store_count == {2'd0, storing_q} && (!storing_q || rx_state[store_slot] == KD_KEX_RX_STORE));
      h_arm :
      assert (!u_dut.u_port.arm_wait ||
              (!rd_valid && u_dut.rx_order_count != 3'd0 && u_dut.u_port.arm_slot == u_dut.rx_order[0]));
      h_data_write :
      assert (!u_dut.u_port.txm_pend ||
              (fill_valid && u_dut.u_port.txm_row[7:KD_KEX_WORD_W] == fill_slot &&
               (apb_last_q || txm_wait_q)));
      h_wait : assert (!txm_wait_q || !apb_last_q);
    end
  end

  always @(posedge clk) begin
    c_sent_after_read : cover (rst_n && msg_sent && rd_valid);
    c_second_in_order : cover (rst_n && msg_wire && u_dut.tx_order_count == 3'd2 && rx_ready_count == 3'd1);
  end

  // Miter

  // The register block reads rd_word only with a read slot, and the engine takes the job fields
  // only at a job start. Those outputs are compared only then, or while the job runs. The job
  // fields come from the head of the queue, whose entries have no reset.
  always @* begin
    if (rst_n) begin
      a_same_hkey_done_tx : assert (g_hkey_done_tx == m_hkey_done_tx);
      a_same_hkey_done_rx : assert (g_hkey_done_rx == m_hkey_done_rx);
      a_same_next_valid : assert (g_next_valid == m_next_valid);
      a_same_next_slot : assert (g_next_slot == m_next_slot);
      a_same_cur_type : assert (g_cur_type == m_cur_type);
      a_same_cur_len : assert (g_cur_len == m_cur_len);
      a_same_cur_seq : assert (g_cur_seq == m_cur_seq);
      a_same_cur_tag : assert (g_cur_tag == m_cur_tag);
      a_same_slot_free : assert (g_slot_free == m_slot_free);
      a_same_slot_pick : assert (g_slot_pick == m_slot_pick);
      a_same_filter_max : assert (g_filter_max == m_filter_max);
      a_same_job_start : assert (g_job_start == m_job_start);
      a_same_job_kind : assert (!(g_job_start || u_dut.run_valid) || g_job_kind == m_job_kind);
      a_same_job_dir : assert (!(g_job_start || u_dut.run_valid) || g_job_dir == m_job_dir);
      a_same_job_slot : assert (!(g_job_start || u_dut.run_valid) || g_job_slot == m_job_slot);
      a_same_job_type : assert (!(g_job_start || u_dut.run_valid) || g_job_type == m_job_type);
      a_same_job_len : assert (!(g_job_start || u_dut.run_valid) || g_job_len == m_job_len);
      a_same_job_seq : assert (!(g_job_start || u_dut.run_valid) || g_job_seq == m_job_seq);
      a_same_job_tag : assert (!(g_job_start || u_dut.run_valid) || g_job_tag == m_job_tag);
      a_same_engine_idle : assert (g_engine_idle == m_engine_idle);
      a_same_engine_busy : assert (g_engine_busy == m_engine_busy);
      a_same_txm_req : assert (g_txm_req == m_txm_req);
      a_same_txm_row : assert (g_txm_row == m_txm_row);
      a_same_txm_wdata : assert (g_txm_wdata == m_txm_wdata);
      a_same_rxm_req : assert (g_rxm_req == m_rxm_req);
      a_same_rxm_row : assert (g_rxm_row == m_rxm_row);
      a_same_fill_valid : assert (g_fill_valid == m_fill_valid);
      a_same_fill_slot : assert (g_fill_slot == m_fill_slot);
      a_same_fill_words : assert (g_fill_words == m_fill_words);
      a_same_tx_busy : assert (g_tx_busy == m_tx_busy);
      a_same_tx_committed : assert (g_tx_committed == m_tx_committed);
      a_same_rd_valid : assert (g_rd_valid == m_rd_valid);
      a_same_rx_count : assert (g_rx_count == m_rx_count);
      a_same_rd_damaged : assert (g_rd_damaged == m_rd_damaged);
      a_same_rd_type : assert (g_rd_type == m_rd_type);
      a_same_rd_len : assert (g_rd_len == m_rd_len);
      a_same_rd_seq : assert (g_rd_seq == m_rd_seq);
      a_same_rd_word : assert (!(g_rd_valid) || g_rd_word == m_rd_word);
      a_same_rd_ready : assert (!(g_rd_valid) || g_rd_ready == m_rd_ready);
      a_same_tx_states : assert (g_tx_states == m_tx_states);
      a_same_rx_states : assert (g_rx_states == m_rx_states);
      a_same_ev_tx_freed : assert (g_ev_tx_freed == m_ev_tx_freed);
      a_same_ev_tx_lost : assert (g_ev_tx_lost == m_ev_tx_lost);
      a_same_ev_tx_ecc : assert (g_ev_tx_ecc == m_ev_tx_ecc);
      a_same_ev_rx_accepted : assert (g_ev_rx_accepted == m_ev_rx_accepted);
      a_same_ev_tag : assert (g_ev_tag == m_ev_tag);
      a_same_ev_replay : assert (g_ev_replay == m_ev_replay);
      a_same_ev_rx_ecc : assert (g_ev_rx_ecc == m_ev_rx_ecc);
      a_same_ev_rx_key : assert (g_ev_rx_key == m_ev_rx_key);
    end
  end

  // The copies hold the same state apart from the entries the mutant may leave different. Queue
  // entries have no reset, so only the live part of the queue is compared.
  reg [SLOTS-1:0] stored_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= {SLOTS{1'b0}};
    end else if (!stop && close_ok) begin
      stored_q[store_slot] <= 1'b1;
    end
  end

  reg same_slots;
  reg same_port;
  reg same_queue;
  reg unstored_idle;

  always @* begin
    same_slots = u_dut.fill_valid == u_mut.fill_valid && u_dut.fill_slot == u_mut.fill_slot &&
        u_dut.fill_words == u_mut.fill_words && u_dut.run_valid == u_mut.run_valid &&
        u_dut.run_entry == u_mut.run_entry && u_dut.pend_hkey_tx == u_mut.pend_hkey_tx &&
        u_dut.pend_hkey_rx == u_mut.pend_hkey_rx && u_dut.pend_tx == u_mut.pend_tx &&
        u_dut.pend_rx == u_mut.pend_rx && u_dut.pend_tx_slot == u_mut.pend_tx_slot &&
        u_dut.pend_rx_slot == u_mut.pend_rx_slot && u_dut.inj_tag_pend == u_mut.inj_tag_pend &&
        u_dut.tx_order_count == u_mut.tx_order_count && u_dut.rx_order_count == u_mut.rx_order_count &&
        u_dut.rx_last_seq == u_mut.rx_last_seq;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (u_dut.tx_state[slot] != u_mut.tx_state[slot] || u_dut.rx_state[slot] != u_mut.rx_state[slot] ||
          u_dut.tx_type_q[slot] != u_mut.tx_type_q[slot] || u_dut.tx_len_q[slot] != u_mut.tx_len_q[slot] ||
          u_dut.tx_seq_q[slot] != u_mut.tx_seq_q[slot] || u_dut.tx_tag_q[slot] != u_mut.tx_tag_q[slot] ||
          u_dut.rx_type_q[slot] != u_mut.rx_type_q[slot] || u_dut.rx_seq_q[slot] != u_mut.rx_seq_q[slot] ||
          u_dut.rx_tag_q[slot] != u_mut.rx_tag_q[slot] || u_dut.tx_order[slot] != u_mut.tx_order[slot])
        same_slots = 1'b0;
`ifdef PAIR_M51
      if (stored_q[slot] && u_dut.rx_len_q[slot] != u_mut.rx_len_q[slot]) same_slots = 1'b0;
`else
      if (u_dut.rx_len_q[slot] != u_mut.rx_len_q[slot]) same_slots = 1'b0;
`endif
`ifdef PAIR_M52
      if (slot < u_dut.rx_order_count && u_dut.rx_order[slot] != u_mut.rx_order[slot]) same_slots = 1'b0;
`else
      if (u_dut.rx_order[slot] != u_mut.rx_order[slot]) same_slots = 1'b0;
`endif
    end

    same_port = u_dut.u_port.txm_pend == u_mut.u_port.txm_pend &&
        u_dut.u_port.txm_row == u_mut.u_port.txm_row && u_dut.u_port.txm_wdata == u_mut.u_port.txm_wdata &&
        u_dut.u_port.pf_word == u_mut.u_port.pf_word && u_dut.u_port.pf_req == u_mut.u_port.pf_req &&
        u_dut.u_port.pf_wait == u_mut.u_port.pf_wait && u_dut.u_port.pf_ready == u_mut.u_port.pf_ready &&
        u_dut.u_port.pf_data == u_mut.u_port.pf_data && u_dut.u_port.arm_wait == u_mut.u_port.arm_wait &&
        u_dut.u_port.arm_slot == u_mut.u_port.arm_slot && u_dut.u_port.rd_valid == u_mut.u_port.rd_valid &&
        u_dut.u_port.rd_slot == u_mut.u_port.rd_slot && u_dut.u_port.rd_damaged == u_mut.u_port.rd_damaged;

    same_queue = u_dut.u_queue.count == u_mut.u_queue.count && u_dut.u_queue.live == u_mut.u_queue.live;
    for (other = 0; other < DEPTH; other = other + 1) begin
      if (other < u_dut.u_queue.count && u_dut.u_queue.entry[other] != u_mut.u_queue.entry[other])
        same_queue = 1'b0;
    end

    // a slot never closed since reset holds no message and no job names it
    unstored_idle = 1'b1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!stored_q[slot]) begin
        if (rx_held[slot]) unstored_idle = 1'b0;
        if (u_dut.pend_rx && u_dut.pend_rx_slot == slot) unstored_idle = 1'b0;
        if (u_dut.run_valid && u_dut.run_entry[4:3] == KD_KEX_JOB_RX && u_dut.run_entry[1:0] == slot)
          unstored_idle = 1'b0;
        for (other = 0; other < DEPTH; other = other + 1) begin
          if (other < u_dut.u_queue.count && u_dut.u_queue.entry[other][4:3] == KD_KEX_JOB_RX &&
              u_dut.u_queue.entry[other][1:0] == slot)
            unstored_idle = 1'b0;
        end
      end
    end
  end

  always @* begin
    if (rst_n) begin
      h_same_slots : assert (same_slots);
      h_same_port : assert (same_port);
      h_same_queue : assert (same_queue);
      h_unstored_idle : assert (unstored_idle);
    end
  end

  // the proof is not vacuous: a stored length is read out
  always @(posedge clk) begin
    c_pair_read : cover (rst_n && rd_valid && g_rd_len != 9'd0);
  end

`ifdef PAIR_M52
  // Receive RAM port and engine as the channel gives them. Read data arrives the cycle after a
  // grant, a refused request is granted in the next cycle, and a receive job that passes runs at
  // least 8 cycles. Jobs that fail may end sooner (a bad tag or a replay).
  reg       rx_granted_q;
  reg       rx_refused_q;
  reg [3:0] job_age_q;
  reg [1:0] arm_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_granted_q <= 1'b0;
      rx_refused_q <= 1'b0;
      job_age_q    <= 4'd0;
    end else begin
      rx_granted_q <= rxm_gnt;
      rx_refused_q <= rxm_req && !rxm_gnt;
      if (job_start) job_age_q <= 4'd0;
      else if (engine_run_q && job_age_q != 4'd15) job_age_q <= job_age_q + 4'd1;
    end
  end

  always @* begin
    assume (!rxm_gnt || rxm_req);
    assume (rxm_rvalid == rx_granted_q);
    assume (!(rxm_req && !rxm_gnt && rx_refused_q));
    assume (!(job_done && u_dut.run_entry[4:3] == KD_KEX_JOB_RX && engine_result == KD_KEX_RES_OK) ||
            job_age_q >= 4'd7);
  end

  // cycles a ready message has waited with no read slot
  wire waiting = !rd_valid && u_dut.rx_order_count != 3'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_age_q <= 2'd0;
    end else if (waiting && !stop && arm_age_q != 2'd3) begin
      arm_age_q <= arm_age_q + 2'd1;
    end else if (!waiting || stop) begin
      arm_age_q <= 2'd0;
    end
  end

  // A message that becomes ready with no read slot is taken within three cycles, before another
  // job can finish, so with no read slot the order holds one entry at most. The mutant writes
  // the slot of the running job into the entry past the last in every cycle without a push, so
  // that entry holds it from the second cycle of the job on.
  always @* begin
    if (rst_n) begin
      h_wait_one : assert (!waiting || (u_dut.rx_order_count == 3'd1 && arm_age_q <= 2'd2));
      h_wait_arm :
      assert (!waiting || u_dut.u_port.arm_wait || arm_age_q == 2'd0 || (arm_age_q == 2'd1 && rx_refused_q));
      h_wait_data : assert (!u_dut.u_port.arm_wait || (rx_granted_q && arm_age_q != 2'd0));
      h_wait_job : assert (!waiting || !engine_run_q || job_age_q < {2'd0, arm_age_q});
      h_order_room : assert (u_dut.rx_order_count <= 3'd3);
      h_order_next :
      assert (!u_dut.run_valid || job_age_q == 4'd0 ||
              u_mut.rx_order[u_dut.rx_order_count[1:0]] == u_dut.run_entry[1:0]);
    end
  end

  always @(posedge clk) begin
    c_pair_refused : cover (rst_n && u_dut.u_port.arm_wait && arm_age_q == 2'd2);
  end
`endif

endmodule
