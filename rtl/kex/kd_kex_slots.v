// Slot states of both directions with the header and tag registers beside
// the slots, the order of ready messages and the dispatch of engine jobs.
// Every state change of a slot is made here, from the framer, deframer,
// engine and APB events of the cycle. Zeroize holds every slot FREE and the
// queues empty while it runs.
module kd_kex_slots (
    clk,
    rst_n,
    stop,
    zero_start,
    send_acc,
    send_len,
    send_type,
    send_seq,
    txd_acc,
    txd_data,
    rxd_acc,
    release_acc,
    inj_tag,
    tx_load,
    rx_apply,
    rx_load_pend,
    rx_floor,
    hkey_done_tx,
    hkey_done_rx,
    next_valid,
    next_slot,
    cur_slot,
    cur_type,
    cur_len,
    cur_seq,
    cur_tag,
    msg_wire,
    msg_ecc,
    msg_lost,
    msg_sent,
    close_slot,
    close_lost,
    slot_free,
    slot_pick,
    filter_max,
    store_start,
    store_slot,
    store_drop,
    close_ok,
    hdr_type,
    hdr_len,
    hdr_seq,
    hdr_tag,
    job_start,
    job_kind,
    job_dir,
    job_slot,
    job_type,
    job_len,
    job_seq,
    job_tag,
    job_busy,
    job_done,
    job_result,
    job_out,
    engine_idle,
    engine_busy,
    txm_req,
    txm_row,
    txm_wdata,
    txm_gnt,
    rxm_req,
    rxm_row,
    rxm_gnt,
    rxm_rvalid,
    rxm_rdata,
    rxm_rdouble,
    fill_valid,
    fill_slot,
    fill_words,
    tx_busy,
    tx_committed,
    rd_valid,
    rx_count,
    rd_damaged,
    rd_type,
    rd_len,
    rd_seq,
    rd_word,
    rd_ready,
    tx_states,
    rx_states,
    ev_tx_freed,
    ev_tx_lost,
    ev_tx_ecc,
    ev_rx_accepted,
    ev_tag,
    ev_replay,
    ev_rx_ecc,
    ev_rx_key
);

  `include "kd_kex.vh"

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire zero_start;
  // APB commands, already checked
  input wire send_acc;
  input wire [KD_KEX_LEN_W-1:0] send_len;
  input wire [7:0] send_type;
  input wire [KD_KEX_SEQ_W-1:0] send_seq;
  input wire txd_acc;
  input wire [31:0] txd_data;
  input wire rxd_acc;
  input wire release_acc;
  input wire inj_tag;
  // key loads
  input wire tx_load;
  input wire rx_apply;
  input wire rx_load_pend;
  input wire [KD_KEX_SEQ_W-1:0] rx_floor;
  output wire hkey_done_tx;
  output wire hkey_done_rx;
  // framer
  output wire next_valid;
  output wire [KD_KEX_SLOT_W-1:0] next_slot;
  input wire [KD_KEX_SLOT_W-1:0] cur_slot;
  output wire [7:0] cur_type;
  output wire [KD_KEX_LEN_W-1:0] cur_len;
  output wire [KD_KEX_SEQ_W-1:0] cur_seq;
  output wire [KD_KEX_BLK_W-1:0] cur_tag;
  input wire msg_wire;
  input wire msg_ecc;
  input wire msg_lost;
  input wire msg_sent;
  input wire [KD_KEX_SLOT_W-1:0] close_slot;
  input wire close_lost;
  // deframer
  output wire slot_free;
  output wire [KD_KEX_SLOT_W-1:0] slot_pick;
  output wire [KD_KEX_SEQ_W-1:0] filter_max;
  input wire store_start;
  input wire [KD_KEX_SLOT_W-1:0] store_slot;
  input wire store_drop;
  input wire close_ok;
  input wire [7:0] hdr_type;
  input wire [KD_KEX_LEN_W-1:0] hdr_len;
  input wire [KD_KEX_SEQ_W-1:0] hdr_seq;
  input wire [KD_KEX_BLK_W-1:0] hdr_tag;
  // engine
  output wire job_start;
  output wire [KD_KEX_JOB_W-1:0] job_kind;
  output wire job_dir;
  output wire [KD_KEX_SLOT_W-1:0] job_slot;
  output wire [7:0] job_type;
  output wire [KD_KEX_LEN_W-1:0] job_len;
  output wire [KD_KEX_SEQ_W-1:0] job_seq;
  output wire [KD_KEX_BLK_W-1:0] job_tag;
  input wire job_busy;
  input wire job_done;
  input wire [KD_KEX_RES_W-1:0] job_result;
  input wire [KD_KEX_BLK_W-1:0] job_out;
  output wire engine_idle;
  output wire engine_busy;
  // slot RAM data ports
  output wire txm_req;
  output wire [KD_KEX_ROW_W-1:0] txm_row;
  output wire [31:0] txm_wdata;
  input wire txm_gnt;
  output wire rxm_req;
  output wire [KD_KEX_ROW_W-1:0] rxm_row;
  input wire rxm_gnt;
  input wire rxm_rvalid;
  input wire [31:0] rxm_rdata;
  input wire rxm_rdouble;
  // status
  output reg fill_valid;
  output reg [KD_KEX_SLOT_W-1:0] fill_slot;
  output reg [KD_KEX_WORD_W:0] fill_words;
  output wire tx_busy;
  output wire [2:0] tx_committed;
  output wire rd_valid;
  output wire [2:0] rx_count;
  output wire rd_damaged;
  output wire [7:0] rd_type;
  output wire [KD_KEX_LEN_W-1:0] rd_len;
  output wire [KD_KEX_SEQ_W-1:0] rd_seq;
  output wire [31:0] rd_word;
  output wire rd_ready;
  output wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] tx_states;
  output wire [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] rx_states;
  // events
  output wire ev_tx_freed;
  output wire [2:0] ev_tx_lost;
  output wire [1:0] ev_tx_ecc;
  output wire ev_rx_accepted;
  output wire ev_tag;
  output wire ev_replay;
  output wire ev_rx_ecc;
  output wire [2:0] ev_rx_key;

  localparam SLOTS = KD_KEX_SLOTS_N;
  localparam SW = KD_KEX_SLOT_W;

  // slot registers

  reg [KD_KEX_STATE_W-1:0] tx_state[0:SLOTS-1];
  reg [KD_KEX_STATE_W-1:0] rx_state[0:SLOTS-1];
  reg [7:0] tx_type_q[0:SLOTS-1];
  reg [KD_KEX_LEN_W-1:0] tx_len_q[0:SLOTS-1];
  reg [KD_KEX_SEQ_W-1:0] tx_seq_q[0:SLOTS-1];
  reg [KD_KEX_BLK_W-1:0] tx_tag_q[0:SLOTS-1];
  reg [7:0] rx_type_q[0:SLOTS-1];
  reg [KD_KEX_LEN_W-1:0] rx_len_q[0:SLOTS-1];
  reg [KD_KEX_SEQ_W-1:0] rx_seq_q[0:SLOTS-1];
  reg [KD_KEX_BLK_W-1:0] rx_tag_q[0:SLOTS-1];

  // state summaries
  reg [SLOTS-1:0] tx_free;
  reg [SLOTS-1:0] tx_commit;
  reg [SLOTS-1:0] rx_free;
  reg [SLOTS-1:0] rx_queued;
  reg [SLOTS-1:0] rx_held;
  integer s;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      tx_free[s] = (tx_state[s] == KD_KEX_TX_FREE);
      tx_commit[s] = (tx_state[s] == KD_KEX_TX_QUEUED) || (tx_state[s] == KD_KEX_TX_READY) ||
          (tx_state[s] == KD_KEX_TX_WIRE);
      rx_free[s] = (rx_state[s] == KD_KEX_RX_FREE);
      rx_queued[s] = (rx_state[s] == KD_KEX_RX_QUEUED);
      rx_held[s] = (rx_state[s] == KD_KEX_RX_READY) || (rx_state[s] == KD_KEX_RX_READ);
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_state_out
      assign tx_states[KD_KEX_STATE_W*g+:KD_KEX_STATE_W] = tx_state[g];
      assign rx_states[KD_KEX_STATE_W*g+:KD_KEX_STATE_W] = rx_state[g];
    end
  endgenerate

  function automatic [2:0] count4(input [3:0] bits);
    count4 = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
  endfunction

  // the last slot is taken when no other is set, so its bit is not needed
  function automatic [SW-1:0] lowest(input [2:0] bits);
    lowest = bits[0] ? 2'd0 : bits[1] ? 2'd1 : bits[2] ? 2'd2 : 2'd3;
  endfunction

  assign tx_busy      = |tx_commit;
  assign tx_committed = count4(tx_commit);
  assign rx_count     = count4(rx_held);

  // the deframer sees the slots as they stood before the cycle
  assign slot_pick    = lowest(rx_free[2:0]);
  assign slot_free    = |rx_free;

  // running job and its result

  reg run_valid;
  reg [KD_KEX_ENTRY_W-1:0] run_entry;

  wire done = job_done && run_valid && !stop;
  wire [KD_KEX_JOB_W-1:0] done_kind = run_entry[KD_KEX_ENTRY_W-1:SW+1];
  wire done_dir = run_entry[SW];
  wire [SW-1:0] done_slot = run_entry[SW-1:0];
  wire done_ok = (job_result == KD_KEX_RES_OK);
  wire done_tx = done && (done_kind == KD_KEX_JOB_TX);
  wire done_rx = done && (done_kind == KD_KEX_JOB_RX);
  wire done_hkey = done && (done_kind == KD_KEX_JOB_HKEY);
  wire tx_job_ok = done_tx && done_ok;
  wire tx_job_drop = done_tx && !done_ok;
  wire rx_job_ok = done_rx && done_ok;

  assign hkey_done_tx = done_hkey && !done_dir;
  assign hkey_done_rx = done_hkey && done_dir;

  // transmit order and the fill slot

  reg [SW-1:0] tx_order[0:SLOTS-1];
  reg [2:0] tx_order_count;

  assign next_valid = (tx_order_count != 3'd0) && !stop;
  assign next_slot  = tx_order[0];

  // slots freed in this cycle may become the fill slot at once
  reg [SLOTS-1:0] tx_freed;

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      tx_freed[s] = ((msg_sent || close_lost) && (close_slot == s[SW-1:0])) ||
          ((msg_lost || msg_ecc) && (cur_slot == s[SW-1:0])) || (tx_job_drop && (done_slot == s[SW-1:0]));
    end
  end

  wire [SLOTS-1:0] tx_free_now = tx_free | tx_freed;
  wire [SW-1:0] tx_pick = lowest(tx_free_now[2:0]);
  wire fill_need = !fill_valid || send_acc;
  wire fill_take = fill_need && |tx_free_now;

  // receive order: the head is the oldest READY slot, including one whose
  // job passes in this cycle while the order is empty

  reg [SW-1:0] rx_order[0:SLOTS-1];
  reg [2:0] rx_order_count;

  wire rx_order_any = (rx_order_count != 3'd0);
  wire head_valid = rx_order_any || rx_job_ok;
  wire [SW-1:0] head_slot = rx_order_any ? rx_order[0] : done_slot;

  // data ports

  wire take;
  wire [SW-1:0] take_slot;
  wire [SW-1:0] rd_slot;
  wire [KD_KEX_LEN_W-1:0] rd_len_all = rx_len_q[rd_slot];

  kd_kex_port u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .stop       (stop),
      .txd_acc    (txd_acc),
      .txd_data   (txd_data),
      .fill_slot  (fill_slot),
      .fill_words (fill_words[KD_KEX_WORD_W-1:0]),
      .txm_req    (txm_req),
      .txm_row    (txm_row),
      .txm_wdata  (txm_wdata),
      .txm_gnt    (txm_gnt),
      .rxd_acc    (rxd_acc),
      .release_acc(release_acc),
      .head_valid (head_valid),
      .head_slot  (head_slot),
      .order_valid(rx_order_any),
      .order_slot (rx_order[0]),
      .rd_len     (rd_len_all),
      .take       (take),
      .take_slot  (take_slot),
      .rxm_req    (rxm_req),
      .rxm_row    (rxm_row),
      .rxm_gnt    (rxm_gnt),
      .rxm_rvalid (rxm_rvalid),
      .rxm_rdata  (rxm_rdata),
      .rxm_rdouble(rxm_rdouble),
      .rd_valid   (rd_valid),
      .rd_slot    (rd_slot),
      .rd_damaged (rd_damaged),
      .rd_word    (rd_word),
      .rd_ready   (rd_ready)
  );

  assign rd_type = rd_valid ? rx_type_q[rd_slot] : 8'd0;
  assign rd_len  = rd_valid ? rd_len_all : {KD_KEX_LEN_W{1'b0}};
  assign rd_seq  = rd_valid ? rx_seq_q[rd_slot] : {KD_KEX_SEQ_W{1'b0}};

  // job requests and dispatch

  // A send or a transmit load can meet a closing frame in one cycle. Each
  // request waits in its own pending bit and one enters the queue a cycle.
  // The hash-key job of a receive load does not queue: it runs next.
  reg pend_hkey_tx;
  reg pend_hkey_rx;
  reg pend_tx;
  reg pend_rx;
  reg [SW-1:0] pend_tx_slot;
  reg [SW-1:0] pend_rx_slot;

  wire push_hkey_tx = pend_hkey_tx;
  wire push_tx = !pend_hkey_tx && pend_tx;
  // a receive job waiting here when a receive load is installed is dropped, not queued
  wire push_rx = !pend_hkey_tx && !pend_tx && pend_rx && !rx_apply;
  wire push = push_hkey_tx || push_tx || push_rx;
  reg [KD_KEX_ENTRY_W-1:0] push_entry;

  always @(*) begin
    if (push_hkey_tx) begin
      push_entry = {KD_KEX_JOB_HKEY, 1'b0, {SW{1'b0}}};
    end else if (push_tx) begin
      push_entry = {KD_KEX_JOB_TX, 1'b0, pend_tx_slot};
    end else begin
      push_entry = {KD_KEX_JOB_RX, 1'b1, pend_rx_slot};
    end
  end

  wire queue_valid;
  wire queue_empty;
  wire [KD_KEX_ENTRY_W-1:0] queue_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign engine_idle = !run_valid && !job_busy;
  assign job_start = engine_idle && (pend_hkey_rx || queue_valid) && !rx_load_pend && !stop;
  assign engine_busy = !engine_idle || !queue_empty || pend_hkey_tx || pend_hkey_rx || pend_tx ||
      pend_rx;

  wire queue_pop = job_start && !pend_hkey_rx;
  wire [KD_KEX_ENTRY_W-1:0] start_entry = pend_hkey_rx ? {KD_KEX_JOB_HKEY, 1'b1, {SW{1'b0}}} :
      queue_head;

  kd_kex_queue u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (stop),
      .kill_rx   (rx_apply),
      .push      (push && !stop),
      .push_entry(push_entry),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head_entry(queue_head),
      .empty     (queue_empty),
      .full      (queue_full)
  );

  // job fields stay put while the job runs
  wire [KD_KEX_ENTRY_W-1:0] job_entry = run_valid ? run_entry : start_entry;
  assign job_kind = job_entry[KD_KEX_ENTRY_W-1:SW+1];
  assign job_dir  = job_entry[SW];
  assign job_slot = job_entry[SW-1:0];

  wire job_tx = (job_kind == KD_KEX_JOB_TX);
  wire job_rx = (job_kind == KD_KEX_JOB_RX);
  assign job_type = job_tx ? tx_type_q[job_slot] : job_rx ? rx_type_q[job_slot] : 8'd0;
  assign job_len = job_tx ? tx_len_q[job_slot] : job_rx ? rx_len_q[job_slot] : {KD_KEX_LEN_W{1'b0}};
  assign job_seq = job_tx ? tx_seq_q[job_slot] : job_rx ? rx_seq_q[job_slot] : {KD_KEX_SEQ_W{1'b0}};
  assign job_tag = job_rx ? rx_tag_q[job_slot] : {KD_KEX_BLK_W{1'b0}};

  // a receive load also drops the frame waiting here
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_hkey_tx <= 1'b0;
      pend_hkey_rx <= 1'b0;
      pend_tx      <= 1'b0;
      pend_rx      <= 1'b0;
      pend_tx_slot <= {SW{1'b0}};
      pend_rx_slot <= {SW{1'b0}};
      run_valid    <= 1'b0;
      run_entry    <= {KD_KEX_ENTRY_W{1'b0}};
    end else if (stop) begin
      pend_hkey_tx <= 1'b0;
      pend_hkey_rx <= 1'b0;
      pend_tx      <= 1'b0;
      pend_rx      <= 1'b0;
      run_valid    <= 1'b0;
    end else begin
      pend_hkey_tx <= tx_load || (pend_hkey_tx && !push_hkey_tx);
      pend_hkey_rx <= rx_apply || (pend_hkey_rx && !job_start);
      pend_tx      <= send_acc || (pend_tx && !push_tx);
      pend_rx      <= close_ok || (pend_rx && !push_rx && !rx_apply);
      if (send_acc) begin
        pend_tx_slot <= fill_slot;
      end
      if (close_ok) begin
        pend_rx_slot <= store_slot;
      end
      if (job_start) begin
        run_valid <= 1'b1;
        run_entry <= start_entry;
      end else if (done) begin
        run_valid <= 1'b0;
      end
    end
  end

  // slot state changes

  reg inj_tag_pend;
  wire [KD_KEX_BLK_W-1:0] inj_mask = {7'd0, inj_tag_pend, 120'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        tx_state[s]  <= KD_KEX_TX_FREE;
        rx_state[s]  <= KD_KEX_RX_FREE;
        tx_type_q[s] <= 8'd0;
        tx_len_q[s]  <= {KD_KEX_LEN_W{1'b0}};
        tx_seq_q[s]  <= {KD_KEX_SEQ_W{1'b0}};
        tx_tag_q[s]  <= {KD_KEX_BLK_W{1'b0}};
        rx_type_q[s] <= 8'd0;
        rx_len_q[s]  <= {KD_KEX_LEN_W{1'b0}};
        rx_seq_q[s]  <= {KD_KEX_SEQ_W{1'b0}};
        rx_tag_q[s]  <= {KD_KEX_BLK_W{1'b0}};
      end

      // slot 0 is the fill slot from the first access after reset
      tx_state[0] <= KD_KEX_TX_FILL;
      fill_valid  <= 1'b1;
      fill_slot   <= {SW{1'b0}};
      fill_words  <= {(KD_KEX_WORD_W + 1) {1'b0}};
    end else if (stop) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        tx_state[s] <= KD_KEX_TX_FREE;
        rx_state[s] <= KD_KEX_RX_FREE;
        tx_tag_q[s] <= {KD_KEX_BLK_W{1'b0}};
        rx_tag_q[s] <= {KD_KEX_BLK_W{1'b0}};
      end
      fill_valid <= 1'b0;
      fill_words <= {(KD_KEX_WORD_W + 1) {1'b0}};
    end else begin
      // transmit
      if (txd_acc) begin
        fill_words <= fill_words + 1'b1;
      end
      if (send_acc) begin
        tx_state[fill_slot]  <= KD_KEX_TX_QUEUED;
        tx_type_q[fill_slot] <= send_type;
        tx_len_q[fill_slot]  <= send_len;
        tx_seq_q[fill_slot]  <= send_seq;
      end
      if (tx_job_ok) begin
        tx_state[done_slot] <= KD_KEX_TX_READY;
        tx_tag_q[done_slot] <= job_out ^ inj_mask;
      end
      if (msg_wire) begin
        tx_state[cur_slot] <= KD_KEX_TX_WIRE;
      end
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (tx_freed[s]) begin
          tx_state[s] <= KD_KEX_TX_FREE;
        end
      end
      if (fill_need) begin
        fill_valid <= |tx_free_now;
        fill_words <= {(KD_KEX_WORD_W + 1) {1'b0}};
      end
      if (fill_take) begin
        fill_slot         <= tx_pick;
        tx_state[tx_pick] <= KD_KEX_TX_FILL;
      end

      // receive
      if (store_start) begin
        rx_state[slot_pick] <= KD_KEX_RX_STORE;
      end
      if (store_drop) begin
        rx_state[store_slot] <= KD_KEX_RX_FREE;
      end
      if (close_ok) begin
        rx_state[store_slot]  <= KD_KEX_RX_QUEUED;
        rx_type_q[store_slot] <= hdr_type;
        rx_len_q[store_slot]  <= hdr_len;
        rx_seq_q[store_slot]  <= hdr_seq;
        rx_tag_q[store_slot]  <= hdr_tag;
      end
      if (rx_apply) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (rx_queued[s]) begin
            rx_state[s] <= KD_KEX_RX_FREE;
          end
        end
      end
      if (done_rx) begin
        rx_state[done_slot] <= done_ok ? KD_KEX_RX_READY : KD_KEX_RX_FREE;
      end
      if (release_acc) begin
        rx_state[rd_slot] <= KD_KEX_RX_FREE;
      end
      if (take) begin
        rx_state[take_slot] <= KD_KEX_RX_READ;
      end
    end
  end

  // ready orders and the early replay filter

  // Receive jobs queue in rising sequence order, because the filter passes
  // only numbers above the last one queued, so the largest queued number is
  // the last one.
  reg [KD_KEX_SEQ_W-1:0] rx_last_seq;
  assign filter_max = |rx_queued ? rx_last_seq : rx_floor;

  wire tx_order_pop = msg_wire;
  wire [2:0] tx_order_left = tx_order_count - {2'b00, tx_order_pop};
  wire rx_order_pop = take && rx_order_any;
  wire rx_order_push = rx_job_ok && !(take && !rx_order_any);
  wire [2:0] rx_order_left = rx_order_count - {2'b00, rx_order_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        tx_order[s] <= {SW{1'b0}};
        rx_order[s] <= {SW{1'b0}};
      end
      tx_order_count <= 3'd0;
      rx_order_count <= 3'd0;
      inj_tag_pend   <= 1'b0;
      rx_last_seq    <= {KD_KEX_SEQ_W{1'b0}};
    end else if (stop) begin
      tx_order_count <= 3'd0;
      rx_order_count <= 3'd0;
      rx_last_seq    <= {KD_KEX_SEQ_W{1'b0}};
      inj_tag_pend   <= !zero_start && (inj_tag_pend || inj_tag);
    end else begin
      if (tx_order_pop) begin
        for (s = 0; s < SLOTS - 1; s = s + 1) begin
          tx_order[s] <= tx_order[s+1];
        end
      end
      if (tx_job_ok) begin
        tx_order[tx_order_left[1:0]] <= done_slot;
      end
      tx_order_count <= tx_order_left + {2'b00, tx_job_ok};

      if (rx_order_pop) begin
        for (s = 0; s < SLOTS - 1; s = s + 1) begin
          rx_order[s] <= rx_order[s+1];
        end
      end
      if (rx_order_push) begin
        rx_order[rx_order_left[1:0]] <= done_slot;
      end
      rx_order_count <= rx_order_left + {2'b00, rx_order_push};

      inj_tag_pend   <= (inj_tag_pend && !tx_job_ok) || inj_tag;
      if (close_ok) begin
        rx_last_seq <= hdr_seq;
      end
    end
  end

  // events

  // a closing word taken in the cycle of a zeroize counts as sent
  wire [2:0] zero_tx_lost = tx_committed - {2'b00, msg_sent};

  assign ev_tx_freed = !stop ? |tx_freed : (zero_start && tx_busy);
  assign ev_tx_lost = zero_start ? zero_tx_lost : ({2'b00, msg_lost} + {2'b00, close_lost});
  assign ev_tx_ecc = {1'b0, msg_ecc} + {1'b0, tx_job_drop};
  assign ev_rx_accepted = rx_job_ok;
  assign ev_tag = done_rx && (job_result == KD_KEX_RES_TAG);
  assign ev_replay = done_rx && (job_result == KD_KEX_RES_REPLAY);
  assign ev_rx_ecc = done_rx && (job_result == KD_KEX_RES_ECC);
  assign ev_rx_key = (zero_start || rx_apply) ? count4(rx_queued) : 3'd0;

  // framer view of its slot
  assign cur_type = tx_type_q[cur_slot];
  assign cur_len = tx_len_q[cur_slot];
  assign cur_seq = tx_seq_q[cur_slot];
  assign cur_tag = tx_tag_q[cur_slot];

endmodule
