// Formal harness for the channel keys: transmit sequence numbers and the receive floor
module kd_fv_kex_keys (
    input wire         clk,
    input wire         rst_n_in,
    input wire         reg_req,
    input wire         reg_write,
    input wire [  7:0] reg_addr,
    input wire [ 31:0] reg_wdata,
    input wire [  3:0] reg_strb,
    input wire         zeroize,
    input wire         key_ld_tx,
    input wire         key_ld_rx,
    input wire [255:0] key_ld_key,
    input wire [ 63:0] key_ld_seq,
    input wire         tx_busy,
    input wire         engine_idle,
    input wire         hkey_done_tx,
    input wire         hkey_done_rx,
    input wire [127:0] job_out,
    input wire         floor_req,
    input wire [ 63:0] floor_seq,
    input wire         fill_valid,
    input wire [  6:0] fill_words
);

  `include "kd_kex.vh"

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  wire        rst_n = started_q && rst_n_in;

  wire        send_acc;
  wire        kex_zero_cmd;
  wire        key_ld_refuse;
  wire        stop;
  wire        zero_busy;
  wire        zero_start;
  wire        rx_apply;
  wire        tx_load;
  wire        tx_key_valid;
  wire        rx_key_valid;
  wire        tx_key_busy;
  wire        rx_key_busy;
  wire [63:0] tx_seq;
  wire [63:0] rx_floor;

  kd_kex_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_req     (reg_req),
      .reg_write   (reg_write),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_strb    (reg_strb),
      .reg_rdata   (),
      .reg_err     (),
      .tx_en       (),
      .rx_en       (),
      .tx_id       (),
      .rx_id       (),
      .send_acc    (send_acc),
      .send_len    (),
      .send_type   (),
      .txd_acc     (),
      .rxd_acc     (),
      .release_acc (),
      .zero_cmd    (kex_zero_cmd),
      .ev_refused  (),
      .zero_busy   (zero_busy),
      .fill_valid  (fill_valid),
      .fill_slot   (2'd0),
      .fill_words  (fill_words),
      .tx_committed(3'd0),
      .rd_valid    (1'b0),
      .rx_count    (3'd0),
      .rd_damaged  (1'b0),
      .tx_key_valid(tx_key_valid),
      .rx_key_valid(rx_key_valid),
      .tx_key_busy (tx_key_busy),
      .rx_key_busy (rx_key_busy),
      .engine_busy (1'b0),
      .on_wire     (1'b0),
      .line_ready  (1'b1),
      .rd_type     (8'd0),
      .rd_len      (9'd0),
      .rd_seq      (64'd0),
      .rd_word     (32'd0),
      .tx_seq      (tx_seq),
      .rx_floor    (rx_floor),
      .tx_states   (12'd0),
      .rx_states   (12'd0),
      .bank_sel    (),
      .bank_rdata  (32'd0),
      .alarm_set   (15'd0),
      .irq         ()
  );

  kd_kex_keys u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .floor_ok     (),
      .stop         (stop),
      .zero_start   (zero_start),
      .zero_busy    (zero_busy),
      .zero_row     (),
      .tx_load      (tx_load),
      .rx_apply     (rx_apply),
      .rx_load_pend (),
      .key_tx       (),
      .key_rx       (),
      .hkey_tx      (),
      .hkey_rx      (),
      .tx_key_valid (tx_key_valid),
      .rx_key_valid (rx_key_valid),
      .tx_key_busy  (tx_key_busy),
      .rx_key_busy  (rx_key_busy),
      .key_usable   (),
      .tx_seq       (tx_seq),
      .rx_floor     (rx_floor)
  );

  // last number taken by a send under the current key
  reg        sent_q;
  reg [63:0] sent_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q     <= 1'b0;
      sent_seq_q <= 64'd0;
    end else if (stop || tx_load) begin
      sent_q <= 1'b0;
    end else if (send_acc) begin
      sent_q     <= 1'b1;
      sent_seq_q <= tx_seq;
    end
  end

  // The floor given with the last receive load, and whether one is waiting. A load waits through
  // a zeroize sweep, and only the zeroize command itself drops it.
  reg        load_q;
  reg [63:0] load_floor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q       <= 1'b0;
      load_floor_q <= 64'd0;
    end else if (key_ld_rx) begin
      load_q       <= 1'b1;
      load_floor_q <= key_ld_seq;
    end else if (rx_apply || zero_start) begin
      load_q <= 1'b0;
    end
  end

  // the floor and its inputs in the cycle before
  reg        checked_q;
  reg [63:0] floor_last_q;
  reg        stop_last_q;
  reg        apply_last_q;
  reg [63:0] apply_floor_q;
  reg        step_last_q;
  reg [63:0] step_seq_q;

  always @(posedge clk) begin
    checked_q     <= rst_n;
    floor_last_q  <= rx_floor;
    stop_last_q   <= stop;
    apply_last_q  <= rx_apply;
    apply_floor_q <= load_floor_q;
    step_last_q   <= floor_req && floor_seq > rx_floor;
    step_seq_q    <= floor_seq;
  end

  always @* begin
    if (rst_n) begin
      a_send_below_ones : assert (!send_acc || tx_seq != {64{1'b1}});
      a_send_seq_rises : assert (!(send_acc && sent_q) || tx_seq > sent_seq_q);
      a_apply_has_load : assert (!rx_apply || load_q);
    end
    if (rst_n && checked_q) begin
      a_floor_rises : assert (stop_last_q || apply_last_q || rx_floor >= floor_last_q);
      a_floor_steps :
      assert (rx_floor == floor_last_q ||
              (stop_last_q ? rx_floor == 64'd0 :
               apply_last_q ? rx_floor == apply_floor_q :
               (step_last_q && rx_floor == step_seq_q)));
      a_floor_by_load : assert (!apply_last_q || stop_last_q || rx_floor == apply_floor_q);
    end
  end

  // Helper invariants for the induction, each proved with the rest
  always @* begin
    if (rst_n) begin
      h_next_seq : assert (!sent_q || (sent_seq_q != {64{1'b1}} && tx_seq == sent_seq_q + 64'd1));
      h_load : assert (u_dut.rx_load_pend == load_q && (!load_q || u_dut.floor_next == load_floor_q));
    end
  end

  always @(posedge clk) begin
    c_load_then_send : cover (rst_n && sent_q && send_acc && tx_seq == sent_seq_q + 64'd1);
    c_floor_step : cover (rst_n && checked_q && step_last_q && !apply_last_q && rx_floor != floor_last_q);
  end

endmodule
