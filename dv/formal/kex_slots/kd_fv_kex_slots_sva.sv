// Channel slot properties as concurrent assertions: legal state steps, one fill and one read slot,
// send and close order, the ready orders and the data port writes

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_fv_kex_slots_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        stop,
    input logic        send_acc,
    input logic        txd_acc,
    input logic        rxd_acc,
    input logic        release_acc,
    input logic        msg_ecc,
    input logic        store_start,
    input logic [ 1:0] fill_slot,
    input logic        fill_valid,
    input logic        close_ok,
    input logic [ 1:0] store_slot,
    input logic        msg_wire,
    input logic [ 1:0] cur_slot,
    input logic        rx_job_ok,
    input logic [ 1:0] done_slot,
    input logic        rd_valid,
    input logic [ 1:0] rd_slot,
    input logic        txm_req,
    input logic        txm_gnt,
    input logic [ 7:0] txm_row,
    input logic [11:0] tx_states,
    input logic [11:0] rx_states,
    input logic [ 2:0] tx_order_count,
    input logic [ 7:0] tx_order,
    input logic [ 2:0] rx_order_count,
    input logic [ 7:0] rx_order
);

  `include "kd_kex.vh"

  localparam SLOTS = KD_KEX_SLOTS_N;

  logic [2:0] tx_state    [SLOTS];
  logic [2:0] rx_state    [SLOTS];
  logic [2:0] tx_before   [SLOTS];
  logic [2:0] rx_before   [SLOTS];
  logic       stop_before;
  logic       checked = 1'b0;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      tx_state[slot] = tx_states[3*slot+:3];
      rx_state[slot] = rx_states[3*slot+:3];
    end
  end

  always_ff @(posedge clk) begin
    tx_before   <= tx_state;
    rx_before   <= rx_state;
    stop_before <= stop;
    checked     <= rst_n;
  end

  // the same step rules as the proof, with a slot freed and refilled in one cycle
  function automatic logic tx_step_ok(logic [2:0] last, logic [2:0] next, logic stopped);
    if (stopped) return next == KD_KEX_TX_FREE;
    if (last == next) return 1'b1;
    case (last)
      KD_KEX_TX_FREE: return next == KD_KEX_TX_FILL;
      KD_KEX_TX_FILL: return next == KD_KEX_TX_QUEUED;
      KD_KEX_TX_QUEUED: return next inside {KD_KEX_TX_READY, KD_KEX_TX_FREE, KD_KEX_TX_FILL};
      KD_KEX_TX_READY: return next == KD_KEX_TX_WIRE;
      KD_KEX_TX_WIRE: return next inside {KD_KEX_TX_FREE, KD_KEX_TX_FILL};
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic rx_step_ok(logic [2:0] last, logic [2:0] next, logic stopped);
    if (stopped) return next == KD_KEX_RX_FREE;
    if (last == next) return 1'b1;
    case (last)
      KD_KEX_RX_FREE: return next == KD_KEX_RX_STORE;
      KD_KEX_RX_STORE: return next inside {KD_KEX_RX_QUEUED, KD_KEX_RX_FREE};
      KD_KEX_RX_QUEUED: return next inside {KD_KEX_RX_READY, KD_KEX_RX_FREE, KD_KEX_RX_READ};
      KD_KEX_RX_READY: return next == KD_KEX_RX_READ;
      KD_KEX_RX_READ: return next == KD_KEX_RX_FREE;
      default: return 1'b0;
    endcase
  endfunction

  // commit order: older[i][j] is set when slot i was committed before slot j
  logic [SLOTS-1:0] tx_older[SLOTS];
  logic [SLOTS-1:0] rx_older[SLOTS];

  function automatic logic tx_committed(logic [2:0] state);
    return state inside {KD_KEX_TX_QUEUED, KD_KEX_TX_READY, KD_KEX_TX_WIRE};
  endfunction

  function automatic logic rx_held(logic [2:0] state);
    return state inside {KD_KEX_RX_QUEUED, KD_KEX_RX_READY, KD_KEX_RX_READ};
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && !stop && send_acc) begin
      for (int other = 0; other < SLOTS; other++) begin
        tx_older[other][fill_slot] <= tx_committed(tx_state[other]) && other != fill_slot;
        tx_older[fill_slot][other] <= 1'b0;
      end
    end
    if (rst_n && !stop && close_ok) begin
      for (int other = 0; other < SLOTS; other++) begin
        rx_older[other][store_slot] <= rx_held(rx_state[other]) && other != store_slot;
        rx_older[store_slot][other] <= 1'b0;
      end
    end
  end

  logic tx_steps_ok;
  logic rx_steps_ok;
  logic wire_in_order;
  logic ready_in_order;
  logic read_in_order;
  logic tx_fifo_ok;
  logic rx_fifo_ok;
  int   fill_count;
  int   read_count;

  always_comb begin
    tx_steps_ok = 1'b1;
    rx_steps_ok = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!tx_step_ok(tx_before[slot], tx_state[slot], stop_before)) tx_steps_ok = 1'b0;
      if (!rx_step_ok(rx_before[slot], rx_state[slot], stop_before)) rx_steps_ok = 1'b0;
    end

    wire_in_order = 1'b1;
    ready_in_order = 1'b1;
    read_in_order = 1'b1;
    for (int other = 0; other < SLOTS; other++) begin
      if (msg_wire && other != cur_slot && tx_older[other][cur_slot] &&
          tx_state[other] inside {KD_KEX_TX_QUEUED, KD_KEX_TX_READY})
        wire_in_order = 1'b0;
      if (rx_job_ok && other != done_slot && rx_older[other][done_slot] &&
          rx_state[other] == KD_KEX_RX_QUEUED)
        ready_in_order = 1'b0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (rx_state[slot] == KD_KEX_RX_READ && rx_before[slot] != KD_KEX_RX_READ) begin
        for (int other = 0; other < SLOTS; other++) begin
          if (other != slot && rx_before[other] == KD_KEX_RX_READY && rx_older[other][slot])
            read_in_order = 1'b0;
        end
      end
    end

    fill_count = 0;
    read_count = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      fill_count += int'(tx_state[slot] == KD_KEX_TX_FILL);
      read_count += int'(rx_state[slot] == KD_KEX_RX_READ);
    end

    tx_fifo_ok = 1'b1;
    rx_fifo_ok = 1'b1;
    begin
      automatic int tx_ready = 0;
      automatic int rx_ready = 0;
      automatic logic [SLOTS-1:0] tx_listed = '0;
      automatic logic [SLOTS-1:0] rx_listed = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        tx_ready += int'(tx_state[slot] == KD_KEX_TX_READY);
        rx_ready += int'(rx_state[slot] == KD_KEX_RX_READY);
      end
      if (tx_order_count != 3'(tx_ready) || rx_order_count != 3'(rx_ready)) begin
        tx_fifo_ok = tx_order_count == 3'(tx_ready);
        rx_fifo_ok = rx_order_count == 3'(rx_ready);
      end
      for (int place = 0; place < SLOTS; place++) begin
        automatic logic [1:0] tx_slot = tx_order[2*place+:2];
        automatic logic [1:0] rx_slot = rx_order[2*place+:2];
        if (place < tx_order_count) begin
          if (tx_state[tx_slot] != KD_KEX_TX_READY || tx_listed[tx_slot]) tx_fifo_ok = 1'b0;
          if (place > 0 && !tx_older[tx_order[2*place-2+:2]][tx_slot]) tx_fifo_ok = 1'b0;
          tx_listed[tx_slot] = 1'b1;
        end
        if (place < rx_order_count) begin
          if (rx_state[rx_slot] != KD_KEX_RX_READY || rx_listed[rx_slot]) rx_fifo_ok = 1'b0;
          if (place > 0 && !rx_older[rx_order[2*place-2+:2]][rx_slot]) rx_fifo_ok = 1'b0;
          rx_listed[rx_slot] = 1'b1;
        end
      end
    end
  end

  a_tx_step :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> tx_steps_ok)
  else $error("a transmit slot took a step outside its state table");

  a_rx_step :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> rx_steps_ok)
  else $error("a receive slot took a step outside its state table");

  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= 1)
  else $error("more than one fill slot");

  a_fill_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid == (fill_count == 1) && (!fill_valid || tx_state[fill_slot] == KD_KEX_TX_FILL))
  else $error("the fill slot shown is not the FILL slot");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_count <= 1)
  else $error("more than one read slot");

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid == (read_count == 1) && (!rd_valid || rx_state[rd_slot] == KD_KEX_RX_READ))
  else $error("the read slot is not the READ slot");

  a_wire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) wire_in_order)
  else $error("slot %0d went on the wire ahead of an older message", cur_slot);

  a_ready_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ready_in_order)
  else $error("slot %0d became ready ahead of a frame that closed before it", done_slot);

  a_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> read_in_order)
  else $error("a slot became the read slot ahead of an older ready message");

  a_tx_order_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fifo_ok)
  else $error("the transmit ready order does not list the READY slots oldest first");

  a_rx_order_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) rx_fifo_ok)
  else $error("the receive ready order does not list the READY slots oldest first");

  a_write_fill_slot :
  assert property (@(posedge clk) disable iff (!rst_n) txm_req && txm_gnt |->
      fill_valid && txm_row[7:KD_KEX_WORD_W] == fill_slot &&
      tx_state[fill_slot] == KD_KEX_TX_FILL)
  else $error("data port write to row %h outside the fill slot", txm_row);

  // new fill and store slots are the lowest free ones, and a fill slot follows a cycle without one
  logic fill_lowest;
  logic store_lowest;
  logic fill_missing;

  always_comb begin
    fill_lowest  = 1'b1;
    store_lowest = 1'b1;
    fill_missing = !stop_before;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tx_before[slot] == KD_KEX_TX_FILL) fill_missing = 1'b0;
      for (int other = 0; other < slot; other++) begin
        if (tx_state[slot] == KD_KEX_TX_FILL && tx_before[slot] != KD_KEX_TX_FILL &&
            tx_state[other] == KD_KEX_TX_FREE)
          fill_lowest = 1'b0;
        if (rx_state[slot] == KD_KEX_RX_STORE && rx_before[slot] != KD_KEX_RX_STORE &&
            rx_before[other] == KD_KEX_RX_FREE)
          store_lowest = 1'b0;
      end
    end
    if (fill_missing) begin
      fill_missing = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (tx_before[slot] == KD_KEX_TX_FREE) fill_missing = 1'b1;
      end
    end
  end

  a_fill_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> fill_lowest)
  else $error("a new fill slot is not the lowest free slot");

  a_fill_taken :
  assert property (@(posedge clk) disable iff (!rst_n) checked && fill_missing |-> fill_valid)
  else $error("no fill slot taken although a slot was free");

  a_store_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> store_lowest)
  else $error("a frame took a slot above the lowest free one");

  // What the proof assumes of the framer, deframer, APB and RAM port, checked here in the whole
  // channel
  logic apb_last;
  int   store_age;

  always_ff @(posedge clk) begin
    apb_last <= send_acc || txd_acc || rxd_acc || release_acc;
    if (store_start) store_age <= 0;
    else store_age <= store_age + 1;
  end

  a_env_apb_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_last |-> !(send_acc || txd_acc || rxd_acc || release_acc))
  else $error("data port or command accepted in two adjacent cycles");

  a_env_ecc_on_wire :
  assert property (@(posedge clk) disable iff (!rst_n) msg_ecc |-> tx_state[cur_slot] == KD_KEX_TX_WIRE)
  else $error("double error on a message not yet on the wire");

  a_env_close_after_store :
  assert property (@(posedge clk) disable iff (!rst_n) close_ok |-> store_age >= 7)
  else $error("frame closed %0d cycles after its first byte", store_age);

  a_env_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n) txm_req && !txm_gnt |=> !txm_req || txm_gnt)
  else $error("data port write waited two cycles");

endmodule

bind kd_kex_slots kd_fv_kex_slots_sva u_fv_slots_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .stop          (stop),
    .send_acc      (send_acc),
    .txd_acc       (txd_acc),
    .rxd_acc       (rxd_acc),
    .release_acc   (release_acc),
    .msg_ecc       (msg_ecc),
    .store_start   (store_start),
    .fill_slot     (fill_slot),
    .fill_valid    (fill_valid),
    .close_ok      (close_ok),
    .store_slot    (store_slot),
    .msg_wire      (msg_wire),
    .cur_slot      (cur_slot),
    .rx_job_ok     (rx_job_ok),
    .done_slot     (done_slot),
    .rd_valid      (rd_valid),
    .rd_slot       (rd_slot),
    .txm_req       (txm_req),
    .txm_gnt       (txm_gnt),
    .txm_row       (txm_row),
    .tx_states     (tx_states),
    .rx_states     (rx_states),
    .tx_order_count(tx_order_count),
    .tx_order      ({tx_order[3], tx_order[2], tx_order[1], tx_order[0]}),
    .rx_order_count(rx_order_count),
    .rx_order      ({rx_order[3], rx_order[2], rx_order[1], rx_order[0]})
);
