// Simulation of the slot proof: the proof's models of the framer, deframer, engine, key unit and
// APB around kd_kex_slots, with random choices, and the concurrent assertions bound in
module tb_fv_kex_slots;

  `include "kd_kex.vh"

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  // free choices, drawn after each rising edge
  logic         zero_cmd = 1'b0;
  logic         send_acc = 1'b0;
  logic         txd_acc = 1'b0;
  logic         rxd_acc = 1'b0;
  logic         release_acc = 1'b0;
  logic         tx_load = 1'b0;
  logic         txm_gnt = 1'b0;
  logic         rxm_gnt = 1'b0;
  logic         rxm_rvalid = 1'b0;
  logic         msg_wire = 1'b0;
  logic         msg_lost = 1'b0;
  logic         msg_ecc = 1'b0;
  logic         msg_sent = 1'b0;
  logic         close_lost = 1'b0;
  logic         frame_begin = 1'b0;
  logic         frame_closed = 1'b0;
  logic         frame_abandon = 1'b0;
  logic         store_start = 1'b0;
  logic         close_ok = 1'b0;
  logic         store_drop = 1'b0;
  logic         job_done = 1'b0;
  logic [  1:0] job_result = '0;

  wire          stop;
  wire          hkey_done_tx;
  wire          next_valid;
  wire  [  1:0] next_slot;
  wire          slot_free;
  wire  [  1:0] slot_pick;
  wire          job_start;
  wire          engine_idle;
  wire          txm_req;
  wire          rxm_req;
  wire          fill_valid;
  wire  [  6:0] fill_words;
  wire          tx_busy;
  wire          rd_valid;
  wire          ev_rx_accepted;
  wire          ev_tx_freed;

  // model state
  logic         zero_busy = 1'b0;
  int           sweep = 0;
  logic         tx_key_busy = 1'b0;
  logic         tx_key_valid = 1'b0;
  logic         rx_load_pend = 1'b0;
  logic         apb_last = 1'b0;
  logic         txm_wait = 1'b0;
  logic         frame_active = 1'b0;
  logic         frame_wired = 1'b0;
  logic [  1:0] cur_slot = '0;
  logic         closing = 1'b0;
  logic [  1:0] close_slot = '0;
  logic         storing = 1'b0;
  logic [  1:0] store_slot = '0;
  int           store_age = 0;
  logic         engine_run = 1'b0;
  int           engine_age = 0;

  assign stop = zero_cmd || zero_busy;
  wire rx_apply = rx_load_pend && engine_idle && !stop;

  int sent = 0;
  int accepted = 0;
  int freed = 0;

  kd_kex_slots u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stop          (stop),
      .zero_start    (zero_cmd),
      .send_acc      (send_acc),
      .send_len      (9'd4),
      .send_type     (8'h21),
      .send_seq      (64'd0),
      .txd_acc       (txd_acc),
      .txd_data      (32'd0),
      .rxd_acc       (rxd_acc),
      .release_acc   (release_acc),
      .inj_tag       (1'b0),
      .tx_load       (tx_load),
      .rx_apply      (rx_apply),
      .rx_load_pend  (rx_load_pend),
      .rx_floor      (64'd0),
      .hkey_done_tx  (hkey_done_tx),
      .hkey_done_rx  (),
      .next_valid    (next_valid),
      .next_slot     (next_slot),
      .cur_slot      (cur_slot),
      .cur_type      (),
      .cur_len       (),
      .cur_seq       (),
      .cur_tag       (),
      .msg_wire      (msg_wire),
      .msg_ecc       (msg_ecc),
      .msg_lost      (msg_lost),
      .msg_sent      (msg_sent),
      .close_slot    (close_slot),
      .close_lost    (close_lost),
      .slot_free     (slot_free),
      .slot_pick     (slot_pick),
      .filter_max    (),
      .store_start   (store_start),
      .store_slot    (store_slot),
      .store_drop    (store_drop),
      .close_ok      (close_ok),
      .hdr_type      (8'd0),
      .hdr_len       (9'd4),
      .hdr_seq       (64'd0),
      .hdr_tag       (128'd0),
      .job_start     (job_start),
      .job_kind      (),
      .job_dir       (),
      .job_slot      (),
      .job_type      (),
      .job_len       (),
      .job_seq       (),
      .job_tag       (),
      .job_busy      (engine_run),
      .job_done      (job_done),
      .job_result    (job_result),
      .job_out       (128'd0),
      .engine_idle   (engine_idle),
      .engine_busy   (),
      .txm_req       (txm_req),
      .txm_row       (),
      .txm_wdata     (),
      .txm_gnt       (txm_gnt),
      .rxm_req       (rxm_req),
      .rxm_row       (),
      .rxm_gnt       (rxm_gnt),
      .rxm_rvalid    (rxm_rvalid),
      .rxm_rdata     (32'd0),
      .rxm_rdouble   (1'b0),
      .fill_valid    (fill_valid),
      .fill_slot     (),
      .fill_words    (fill_words),
      .tx_busy       (tx_busy),
      .tx_committed  (),
      .rd_valid      (rd_valid),
      .rx_count      (),
      .rd_damaged    (),
      .rd_type       (),
      .rd_len        (),
      .rd_seq        (),
      .rd_word       (),
      .rd_ready      (),
      .tx_states     (),
      .rx_states     (),
      .ev_tx_freed   (ev_tx_freed),
      .ev_tx_lost    (),
      .ev_tx_ecc     (),
      .ev_rx_accepted(ev_rx_accepted),
      .ev_tag        (),
      .ev_replay     (),
      .ev_rx_ecc     (),
      .ev_rx_key     ()
  );

  always #1 clk = !clk;

  // models, as in the proof harness
  always @(posedge clk) begin
    sent     <= sent + int'(rst_n && msg_sent && !stop);
    accepted <= accepted + int'(rst_n && ev_rx_accepted);
    freed    <= freed + int'(rst_n && ev_tx_freed);
    apb_last <= send_acc || txd_acc || rxd_acc || release_acc;
    txm_wait <= txm_req && !txm_gnt;
    rxm_rvalid <= rxm_req && rxm_gnt && !stop;
    if (!rst_n) begin
      zero_busy <= 1'b0;
      tx_key_busy <= 1'b0;
      tx_key_valid <= 1'b0;
      rx_load_pend <= 1'b0;
      frame_active <= 1'b0;
      closing <= 1'b0;
      storing <= 1'b0;
      engine_run <= 1'b0;
    end else begin
      if (zero_cmd) begin
        zero_busy <= 1'b1;
        sweep     <= $urandom_range(260, 5);
      end else if (zero_busy) begin
        sweep <= sweep - 1;
        if (sweep == 1) zero_busy <= 1'b0;
      end

      if (stop) begin
        tx_key_busy  <= 1'b0;
        tx_key_valid <= 1'b0;
      end else if (tx_load) begin
        tx_key_busy  <= 1'b1;
        tx_key_valid <= 1'b0;
      end else if (hkey_done_tx) begin
        tx_key_busy  <= 1'b0;
        tx_key_valid <= 1'b1;
      end

      if (zero_cmd || rx_apply) rx_load_pend <= 1'b0;
      else if ($urandom_range(599) == 0) rx_load_pend <= 1'b1;

      if (stop) begin
        frame_active <= 1'b0;
        frame_wired  <= 1'b0;
        closing      <= 1'b0;
      end else begin
        if (frame_begin) begin
          frame_active <= 1'b1;
          frame_wired  <= 1'b0;
          cur_slot     <= next_slot;
        end else if (msg_lost || msg_ecc || frame_closed || frame_abandon) begin
          frame_active <= 1'b0;
          frame_wired  <= 1'b0;
        end else if (msg_wire) begin
          frame_wired <= 1'b1;
        end
        if (frame_closed) begin
          closing    <= 1'b1;
          close_slot <= cur_slot;
        end else if (msg_sent || close_lost) begin
          closing <= 1'b0;
        end
      end

      if (store_start) begin
        storing    <= 1'b1;
        store_slot <= slot_pick;
        store_age  <= 0;
      end else if (close_ok || store_drop) begin
        storing <= 1'b0;
      end else begin
        store_age <= store_age + 1;
      end

      if (stop || job_done) begin
        engine_run <= 1'b0;
      end else if (job_start) begin
        engine_run <= 1'b1;
        engine_age <= 0;
      end else begin
        engine_age <= engine_age + 1;
      end
    end
  end

  // Choices after each edge, within the proof's assumptions. The framer and deframer act at
  // random, APB at most every other cycle, and a data write waits one cycle at most.
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < 200000; cycle++) begin
      @(negedge clk);
      rst_n    = $urandom_range(49999) != 0;
      zero_cmd = $urandom_range(4999) == 0;
      tx_load  = $urandom_range(99) < 5 && !tx_busy && !tx_key_busy && !zero_busy;

      send_acc    = 1'b0;
      txd_acc     = 1'b0;
      rxd_acc     = 1'b0;
      release_acc = 1'b0;
      if (!apb_last) begin
        case ($urandom_range(7))
          0, 1: send_acc = fill_valid && tx_key_valid && !tx_key_busy && !zero_busy;
          2, 3: txd_acc = fill_valid && fill_words != 7'd64 && !zero_busy;
          4: rxd_acc = rd_valid;
          5: release_acc = rd_valid;
          default: ;
        endcase
      end
      #0;
      txm_gnt = txm_req && (txm_wait || $urandom_range(1));
      rxm_gnt = $urandom_range(3) != 0;

      frame_begin   = !frame_active && next_valid && !stop && $urandom_range(3) == 0;
      msg_wire      = frame_active && !frame_wired && !stop && $urandom_range(3) == 0;
      msg_lost      = frame_active && frame_wired && $urandom_range(299) == 0;
      msg_ecc       = frame_active && frame_wired && !msg_lost && !stop && $urandom_range(299) == 0;
      frame_closed  = frame_active && frame_wired && !closing && !msg_lost && !msg_ecc && !stop &&
          $urandom_range(19) == 0;
      frame_abandon = frame_active && !frame_wired && !msg_wire && $urandom_range(49) == 0;
      msg_sent      = closing && $urandom_range(3) == 0;
      close_lost    = closing && !msg_sent && $urandom_range(199) == 0;

      store_start = !storing && slot_free && !stop && $urandom_range(9) == 0;
      close_ok    = storing && store_age >= 7 && !(rx_apply || zero_cmd) && $urandom_range(9) == 0;
      store_drop  = storing && !close_ok && ((rx_apply || zero_cmd) || $urandom_range(59) == 0);

      job_done   = engine_run && !stop && engine_age >= 2 && $urandom_range(9) == 0;
      job_result = $urandom_range(9) == 0 ? 2'($urandom_range(3, 1)) : KD_KEX_RES_OK;
    end
    @(negedge clk);
    send_acc = 1'b0;
    repeat (4) @(posedge clk);
    $display("%0d messages sent, %0d transmit slots freed, %0d received", sent, freed, accepted);
    if (sent == 0 || accepted == 0) begin
      $error("traffic did not reach every case");
    end else begin
      $display("KD-PASS tb_fv_kex_slots");
    end
    $finish;
  end

endmodule
