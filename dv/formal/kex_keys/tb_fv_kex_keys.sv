// Simulation of the sequence number and floor proof with its concurrent assertions
module tb_fv_kex_keys;

  `include "kd_kex.vh"

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         reg_req = 1'b0;
  logic         reg_write = 1'b0;
  logic [  7:0] reg_addr = '0;
  logic [ 31:0] reg_wdata = '0;
  logic         zeroize = 1'b0;
  logic         key_ld_tx = 1'b0;
  logic         key_ld_rx = 1'b0;
  logic [ 63:0] key_ld_seq = '0;
  logic         engine_idle = 1'b1;
  logic         hkey_done_tx = 1'b0;
  logic         hkey_done_rx = 1'b0;
  logic         floor_req = 1'b0;
  logic [ 63:0] floor_seq = '0;

  wire          send_acc;
  wire          kex_zero_cmd;
  wire          zero_busy;
  wire          key_ld_refuse;
  wire          tx_key_valid;
  wire          rx_key_valid;
  wire          tx_key_busy;
  wire          rx_key_busy;
  wire  [ 63:0] tx_seq;
  wire  [ 63:0] rx_floor;

  int           sends = 0;
  int           refusals = 0;
  int           steps = 0;

  kd_kex_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_req     (reg_req),
      .reg_write   (reg_write),
      .reg_addr    (reg_addr),
      .reg_wdata   (reg_wdata),
      .reg_strb    (4'hF),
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
      .fill_valid  (1'b1),
      .fill_slot   (2'd0),
      .fill_words  (7'd64),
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
      .key_ld_key   ({8{$urandom}}),
      .key_ld_seq   (key_ld_seq),
      .key_ld_refuse(key_ld_refuse),
      .send_acc     (send_acc),
      .tx_busy      (1'b0),
      .engine_idle  (engine_idle),
      .hkey_done_tx (hkey_done_tx),
      .hkey_done_rx (hkey_done_rx),
      .job_out      (128'd1),
      .floor_req    (floor_req),
      .floor_seq    (floor_seq),
      .floor_ok     (),
      .stop         (),
      .zero_start   (),
      .zero_busy    (zero_busy),
      .zero_row     (),
      .tx_load      (),
      .rx_apply     (),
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

  always #1 clk = !clk;

  always @(posedge clk) begin
    if (rst_n) begin
      sends    += int'(send_acc);
      refusals += int'(reg_req && reg_addr == KD_KEX_SEND && !send_acc && &tx_seq);
      steps    += int'(floor_req && floor_seq > rx_floor);
    end
  end

  // Sends on every other cycle at most, loads near the end of the number space, and tag-pass steps
  // with numbers around the floor
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < 40000; cycle++) begin
      @(negedge clk);
      rst_n        = $urandom_range(9999) != 0;
      reg_req      = !reg_req && $urandom_range(99) < 60;
      reg_write    = 1'b1;
      reg_addr     = $urandom_range(99) < 95 ? KD_KEX_SEND : KD_KEX_CMD;
      reg_wdata    = reg_addr == KD_KEX_SEND ? 32'h0021_0004 :
          ($urandom_range(9) == 0 ? 32'd1 << KD_KEX_CMD_ZEROIZE : 32'd0);
      zeroize      = $urandom_range(1999) == 0;
      key_ld_tx    = !key_ld_refuse && $urandom_range(99) < 2;
      key_ld_rx    = $urandom_range(99) < 1;
      key_ld_seq   = $urandom_range(1) ? 64'hFFFF_FFFF_FFFF_FFF0 + 64'($urandom_range(15)) :
          64'($urandom_range(1000));
      engine_idle  = $urandom_range(99) < 70;
      hkey_done_tx = tx_key_busy && $urandom_range(9) == 0;
      hkey_done_rx = rx_key_busy && $urandom_range(9) == 0;
      floor_req    = $urandom_range(99) < 20;
      floor_seq    = rx_floor + 64'($urandom_range(6)) - 64'd3;
    end
    @(negedge clk);
    reg_req = 1'b0;
    repeat (4) @(posedge clk);
    $display("%0d sends, %0d refused at all ones, %0d floor steps", sends, refusals, steps);
    if (sends == 0 || refusals == 0 || steps == 0) begin
      $error("traffic did not reach every case");
    end else begin
      $display("KD-PASS tb_fv_kex_keys");
    end
    $finish;
  end

endmodule
