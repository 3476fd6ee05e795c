// kd_kex checks
module kd_kex_sva (
    clk,
    rst_n,
    stop,
    zero_start,
    zero_busy,
    reg_req,
    reg_write,
    reg_addr,
    reg_strb,
    reg_rdata,
    reg_err,
    send_acc,
    txd_acc,
    rxd_acc,
    rd_valid,
    rd_ready,
    fill_valid,
    fill_slot,
    fill_words,
    tx_states,
    rx_states,
    txm_req,
    txm_gnt,
    txm_row,
    rxf_mem_req,
    rxf_mem_row,
    store_slot,
    hdr_len,
    rxf_byte_left,
    line_rx_valid,
    queue_push,
    queue_full,
    txf_mem_gnt,
    rxm_gnt,
    tx_eng_gnt,
    rx_eng_gnt,
    tx_load,
    rx_apply,
    tx_seq,
    rx_floor,
    key_tx,
    key_rx,
    hkey_tx,
    hkey_rx,
    key_ld_tx,
    key_ld_refuse,
    job_start,
    job_busy,
    job_kind,
    job_slot,
    tx_en,
    line_ready,
    line_tx_word,
    line_tx_valid,
    line_tx_take,
    on_wire
);

  `include "kd_kex.vh"

  input logic clk;
  input logic rst_n;
  input logic stop;
  input logic zero_start;
  input logic zero_busy;
  // register window
  input logic reg_req;
  input logic reg_write;
  input logic [KD_KEX_ADDR_W-1:0] reg_addr;
  input logic [3:0] reg_strb;
  input logic [31:0] reg_rdata;
  input logic reg_err;
  input logic send_acc;
  input logic txd_acc;
  input logic rxd_acc;
  input logic rd_valid;
  input logic rd_ready;
  // slots
  input logic fill_valid;
  input logic [KD_KEX_SLOT_W-1:0] fill_slot;
  input logic [KD_KEX_WORD_W:0] fill_words;
  input logic [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] tx_states;
  input logic [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] rx_states;
  input logic txm_req;
  input logic txm_gnt;
  input logic [KD_KEX_ROW_W-1:0] txm_row;
  input logic rxf_mem_req;
  input logic [KD_KEX_ROW_W-1:0] rxf_mem_row;
  input logic [KD_KEX_SLOT_W-1:0] store_slot;
  input logic [KD_KEX_LEN_W-1:0] hdr_len;
  input logic rxf_byte_left;
  input logic line_rx_valid;
  input logic queue_push;
  input logic queue_full;
  // grants
  input logic txf_mem_gnt;
  input logic rxm_gnt;
  input logic tx_eng_gnt;
  input logic rx_eng_gnt;
  // keys and numbers
  input logic tx_load;
  input logic rx_apply;
  input logic [KD_KEX_SEQ_W-1:0] tx_seq;
  input logic [KD_KEX_SEQ_W-1:0] rx_floor;
  input logic [KD_KEX_KEY_W-1:0] key_tx;
  input logic [KD_KEX_KEY_W-1:0] key_rx;
  input logic [KD_KEX_BLK_W-1:0] hkey_tx;
  input logic [KD_KEX_BLK_W-1:0] hkey_rx;
  input logic key_ld_tx;
  input logic key_ld_refuse;
  // engine
  input logic job_start;
  input logic job_busy;
  input logic [KD_KEX_JOB_W-1:0] job_kind;
  input logic [KD_KEX_SLOT_W-1:0] job_slot;
  // line
  input logic tx_en;
  input logic line_ready;
  input logic [31:0] line_tx_word;
  input logic line_tx_valid;
  input logic line_tx_take;
  input logic on_wire;

  // disable iff reads the reset through this wire, so lint sees no synchronous use of it
  wire in_reset = !rst_n;

  function automatic logic [KD_KEX_STATE_W-1:0] state_of(
      input logic [KD_KEX_STATE_W*KD_KEX_SLOTS_N-1:0] states, input logic [KD_KEX_SLOT_W-1:0] slot);
    return states[KD_KEX_STATE_W*slot+:KD_KEX_STATE_W];
  endfunction

  // slot writes
  a_apb_write_fill_slot :
  assert property (@(posedge clk) disable iff (in_reset) txm_req && txm_gnt |->
      fill_valid && (txm_row[KD_KEX_ROW_W-1:KD_KEX_WORD_W] == fill_slot) &&
      (state_of(
      tx_states, fill_slot
  ) == KD_KEX_TX_FILL))
  else $error("data port write to row %h outside the fill slot", $sampled(txm_row));

  a_apb_write_not_lost :
  assert property (@(posedge clk) disable iff (in_reset) txd_acc |-> !txm_req || txm_gnt)
  else $error("data port write accepted over one still waiting");

  wire [KD_KEX_SLOT_W-1:0] rxf_slot = rxf_mem_row[KD_KEX_ROW_W-1:KD_KEX_WORD_W];
  wire [  KD_KEX_WORD_W:0] rxf_word = {1'b0, rxf_mem_row[KD_KEX_WORD_W-1:0]};
  wire [  KD_KEX_WORD_W:0] hdr_words = hdr_len[KD_KEX_LEN_W-1:2] + {6'd0, |hdr_len[1:0]};

  a_rxf_write_own_slot :
  assert property (@(posedge clk) disable iff (in_reset) rxf_mem_req && !stop |->
      (rxf_slot == store_slot) && (state_of(
      rx_states, store_slot
  ) == KD_KEX_RX_STORE) && (rxf_word < hdr_words))
  else $error("deframer write to row %h outside its slot or length", $sampled(rxf_mem_row));

  a_rxf_write_spacing :
  assert property (@(posedge clk) disable iff (in_reset) rxf_mem_req |=> !rxf_mem_req)
  else $error("deframer took the port in two cycles in a row");

  a_rxf_word_spacing :
  assert property (@(posedge clk) disable iff (in_reset) line_rx_valid |-> !rxf_byte_left)
  else $error("received word before the last one was unstuffed");

  a_queue_room :
  assert property (@(posedge clk) disable iff (in_reset) queue_push |-> !queue_full)
  else $error("job queue overflow");

  // zeroize
  a_zeroize_blocks :
  assert property (@(posedge clk) disable iff (in_reset) stop |->
      !txf_mem_gnt && !txm_gnt && !rxm_gnt && !tx_eng_gnt && !rx_eng_gnt && !job_start)
  else $error("RAM access or job start during zeroize");

  a_zeroize_time :
  assert property (@(posedge clk) disable iff (in_reset) zero_start |-> ##[1:300] !zero_busy)
  else $error("zeroize busy for more than 300 cycles");

  a_zeroize_clears :
  assert property (@(posedge clk) disable iff (in_reset) $fell(
      zero_busy
  ) |-> (key_tx == '0) && (key_rx == '0) && (hkey_tx == '0) && (hkey_rx == '0) && (tx_seq == '0) &&
      (rx_floor == '0) && (tx_states == '0) && (rx_states == '0))
  else $error("key material or a slot left after zeroize");

  // numbers
  a_floor_rises :
  assert property (@(posedge clk) disable iff (in_reset) !rx_apply && !stop |=> rx_floor >= $past(
      rx_floor
  ))
  else $error("receive floor fell without a key load");

  logic send_seen;
  logic [KD_KEX_SEQ_W-1:0] send_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_seen <= 1'b0;
      send_last <= '0;
    end else if (tx_load || stop) begin
      send_seen <= 1'b0;
    end else if (send_acc) begin
      send_seen <= 1'b1;
      send_last <= tx_seq;
    end
  end

  a_send_seq_rises :
  assert property (@(posedge clk) disable iff (in_reset) send_acc |->
      (tx_seq != '1) && (!send_seen || (tx_seq > send_last)))
  else $error("send took sequence number %h after %h", $sampled(tx_seq), $sampled(send_last));

  a_key_load_not_refused :
  assert property (@(posedge clk) disable iff (in_reset) key_ld_tx |-> !key_ld_refuse)
  else $error("transmit key load given while refused");

  // data ports
  a_tx_data_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      reg_req && reg_write && (reg_addr == KD_KEX_TX_DATA) &&
      (!fill_valid || (fill_words == KD_KEX_SLOT_ROWS) || (reg_strb != 4'hF) || zero_busy) |->
      reg_err && !txd_acc)
  else $error("data port write accepted without room in a fill slot");

  a_send_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      reg_req && reg_write && (reg_addr == KD_KEX_SEND) && (!fill_valid || (tx_seq == '1)) |->
      reg_err && !send_acc)
  else $error("send accepted without a fill slot or sequence number");

  a_rx_data_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      reg_req && !reg_write && (reg_addr == KD_KEX_RX_DATA) && !rd_valid |->
      reg_err && (reg_rdata == 32'd0) && !rxd_acc)
  else $error("data port read accepted without a read slot");

  a_rx_data_ready :
  assert property (@(posedge clk) disable iff (in_reset) rxd_acc |-> rd_ready)
  else $error("data port read before its prefetch arrived");

  // the status bit of the framer agrees with the slot states
  wire any_wire = (state_of(
      tx_states, 2'd0
  ) == KD_KEX_TX_WIRE) || (state_of(
      tx_states, 2'd1
  ) == KD_KEX_TX_WIRE) || (state_of(
      tx_states, 2'd2
  ) == KD_KEX_TX_WIRE) || (state_of(
      tx_states, 2'd3
  ) == KD_KEX_TX_WIRE);

  a_on_wire_state :
  assert property (@(posedge clk) disable iff (in_reset) !stop |-> on_wire == any_wire)
  else $error("TX_ON_WIRE disagrees with the slot states");

  // engine
  a_job_slot_queued :
  assert property (@(posedge clk) disable iff (in_reset) job_start && (job_kind != KD_KEX_JOB_HKEY) |->
      (job_kind == KD_KEX_JOB_TX) ? (state_of(
      tx_states, job_slot
  ) == KD_KEX_TX_QUEUED) : (state_of(
      rx_states, job_slot
  ) == KD_KEX_RX_QUEUED))
  else $error("job started on slot %0d, which is not QUEUED", $sampled(job_slot));

  a_job_start_idle :
  assert property (@(posedge clk) disable iff (in_reset) job_start |-> !job_busy)
  else $error("job started while the engine is busy");

  // line handshake: the word stays until taken, unless the line stops or a zeroize withdraws it
  a_line_word_held :
  assert property (@(posedge clk) disable iff (in_reset) line_tx_valid && !line_tx_take && !zero_start |=>
      !tx_en || !line_ready || (line_tx_valid && $stable(
      line_tx_word
  )))
  else $error("line word changed or withdrawn before it was taken");

  a_line_word_enabled :
  assert property (@(posedge clk) disable iff (in_reset) !tx_en || !line_ready |=> !line_tx_valid)
  else $error("line word offered with the transmitter off");

endmodule

bind kd_kex kd_kex_sva u_kd_kex_sva (
    .clk          (pclk),
    .rst_n        (presetn),
    .stop         (stop),
    .zero_start   (zero_start),
    .zero_busy    (zero_busy),
    .reg_req      (reg_req),
    .reg_write    (reg_write),
    .reg_addr     (reg_addr),
    .reg_strb     (reg_strb),
    .reg_rdata    (reg_rdata),
    .reg_err      (reg_err),
    .send_acc     (send_acc),
    .txd_acc      (txd_acc),
    .rxd_acc      (rxd_acc),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .fill_valid   (fill_valid),
    .fill_slot    (fill_slot),
    .fill_words   (fill_words),
    .tx_states    (tx_states),
    .rx_states    (rx_states),
    .txm_req      (txm_req),
    .txm_gnt      (txm_gnt),
    .txm_row      (txm_row),
    .rxf_mem_req  (rxf_mem_req),
    .rxf_mem_row  (rxf_mem_row),
    .store_slot   (store_slot),
    .hdr_len      (hdr_len),
    .rxf_byte_left(rxf_bytes_left),
    .line_rx_valid(line_rx_valid),
    .queue_push   (u_slots.push && !stop),
    .queue_full   (u_slots.queue_full),
    .txf_mem_gnt  (txf_mem_gnt),
    .rxm_gnt      (rxm_gnt),
    .tx_eng_gnt   (tx_eng_gnt),
    .rx_eng_gnt   (rx_eng_gnt),
    .tx_load      (tx_load),
    .rx_apply     (rx_apply),
    .tx_seq       (tx_seq),
    .rx_floor     (rx_floor),
    .key_tx       (key_tx),
    .key_rx       (key_rx),
    .hkey_tx      (hkey_tx),
    .hkey_rx      (hkey_rx),
    .key_ld_tx    (key_ld_tx),
    .key_ld_refuse(key_ld_refuse),
    .job_start    (job_start),
    .job_busy     (job_busy),
    .job_kind     (job_kind),
    .job_slot     (job_slot),
    .tx_en        (tx_en),
    .line_ready   (line_ready),
    .line_tx_word (line_tx_word),
    .line_tx_valid(line_tx_valid),
    .line_tx_take (line_tx_take),
    .on_wire      (on_wire)
);
