// Key-exchange channel through the whole block: one kd_otne in near-end loopback
`timescale 1ns / 1ps
module tb_kex_top;

  `include "kd_kex.vh"

  localparam [11:0] R_VERSION = 12'h004;
  localparam [11:0] R_CTRL = 12'h010;
  localparam [11:0] R_CMD = 12'h030;
  localparam [11:0] R_KEY0 = 12'h040;
  localparam [11:0] R_LOAD_CTR_LO = 12'h060;
  localparam [11:0] R_STATUS = 12'h070;
  localparam [11:0] R_KEX = 12'h400;
  localparam [31:0] CTRL_LOOPBACK = 32'h24;
  localparam [31:0] CMD_SNAPSHOT = 32'h1;
  localparam [31:0] CMD_LOAD_CHAN_TX = 32'h804;
  localparam [31:0] CMD_LOAD_CHAN_RX = 32'h904;
  localparam [31:0] CLIENT_GCC = 32'hC11E_17B5;
  localparam WORDS = 408;
  localparam GCC_WORD = 306;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;
  always #1.1765 clk = ~clk;
  initial begin
    #0.3;
    forever #5 pclk = ~pclk;
  end

  // DUT
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 11:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  wire  [ 31:0] prdata;
  wire          pready;
  wire          pslverr;
  wire          irq;
  logic         client_tx_valid = 1'b0;
  logic         client_tx_sof = 1'b0;
  logic [319:0] client_tx_data = '0;
  wire          client_rx_valid;
  wire          client_rx_sof;
  wire  [319:0] client_rx_data;
  wire          line_valid;
  wire  [319:0] line_data;

  kd_otne dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .line_rx_valid  (line_valid),
      .line_rx_data   (line_data),
      .line_tx_valid  (line_valid),
      .line_tx_data   (line_data),
      .client_tx_valid(client_tx_valid),
      .client_tx_sof  (client_tx_sof),
      .client_tx_data (client_tx_data),
      .client_rx_valid(client_rx_valid),
      .client_rx_sof  (client_rx_sof),
      .client_rx_data (client_rx_data),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (4'hF),
      .pprot          (3'b000),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  int errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // client: random frames with the MFAS counting and a fixed pattern in the channel bytes
  localparam PM_WORD = 204;
  localparam PM_STAT_BYTE = 11;
  int client_word = 0;
  int client_frame = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      client_tx_valid = 1'b1;
      client_tx_sof   = (client_word == 0);
      for (int i = 0; i < 10; i++) client_tx_data[32*i+:32] = $urandom;
      if (client_word == 0) client_tx_data[319-8*6-:8] = 8'(client_frame);
      if (client_word == GCC_WORD) client_tx_data[319-:32] = CLIENT_GCC;
      // PM STAT normal, so a random AIS, LCK or OCI code never squelches the client
      if (client_word == PM_WORD) client_tx_data[319-8*PM_STAT_BYTE-:8] = 8'h01;
      client_word++;
      if (client_word == WORDS) begin
        client_word = 0;
        client_frame++;
      end
    end
  end

  // what the client gets in the channel bytes, before and after the receive enable
  // The enable reaches the client a few words later, so frames count from the second one after it.
  int rx_word = 0;
  int gcc_zeros = 0;
  int gcc_passed = 0;
  int rx_en_frames = 0;
  bit link_up = 0;

  always @(posedge clk) begin
    if (client_rx_valid) begin
      if (client_rx_sof) begin
        rx_word = 0;
        rx_en_frames = dut.gcc_rx_en ? rx_en_frames + 1 : 0;
      end
      if (rx_word == GCC_WORD) begin
        if (client_rx_data[319-:32] == 32'h0) gcc_zeros++;
        else if (client_rx_data[319-:32] == CLIENT_GCC) gcc_passed++;
        if (rx_en_frames >= 2)
          check(client_rx_data[319-:32] == 32'h0, $sformatf(
                "channel bytes to the client %08x", client_rx_data[319-:32]));
        if (link_up && !dut.gcc_rx_en)
          check(client_rx_data[319-:32] == CLIENT_GCC, "client bytes of word 306");
      end
      rx_word++;
    end
  end

  // APB
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    @(negedge pclk);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = wdata;
    @(negedge pclk);
    penable = 1'b1;
    @(posedge pclk);
    rdata = prdata;
    err   = pslverr;
    @(negedge pclk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    check(!err, $sformatf("write %03x = %08x refused", addr, data));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'h0, data, err);
    check(!err, $sformatf("read %03x refused", addr));
  endtask

  // messages dense in flag and escape bytes
  localparam MESSAGES = 4;
  int lengths[MESSAGES] = '{1, 16, 37, 256};
  byte unsigned payload[MESSAGES][256];

  function automatic logic [31:0] payload_word(input int m, input int w);
    logic [31:0] value = '0;
    for (int b = 0; b < 4; b++) if (4 * w + b < lengths[m]) value[31-8*b-:8] = payload[m][4*w+b];
    return value;
  endfunction

  task automatic load_channel_keys(input logic [255:0] key);
    for (int k = 0; k < 8; k++) wr(R_KEY0 + 4 * k, key[255-32*k-:32]);
    wr(R_LOAD_CTR_LO, 1);
    wr(R_CMD, CMD_LOAD_CHAN_TX);
    for (int k = 0; k < 8; k++) wr(R_KEY0 + 4 * k, key[255-32*k-:32]);
    wr(R_CMD, CMD_LOAD_CHAN_RX);
  endtask

  task automatic send(input int m);
    logic [31:0] status;
    do rd(R_KEX + KD_KEX_STATUS, status); while (!status[KD_KEX_ST_FILL]);
    for (int w = 0; w < (lengths[m] + 3) / 4; w++) wr(R_KEX + KD_KEX_TX_DATA, payload_word(m, w));
    wr(R_KEX + KD_KEX_SEND, {8'd0, 8'(m + 5), 16'(lengths[m])});
  endtask

  task automatic receive(input int m);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] word;
    int polls = 0;
    do begin
      rd(R_KEX + KD_KEX_STATUS, status);
      polls++;
      repeat (50) @(posedge pclk);
    end while (!status[KD_KEX_ST_RX_READY] && polls < 4000);
    check(status[KD_KEX_ST_RX_READY], $sformatf("message %0d never arrived", m));
    if (!status[KD_KEX_ST_RX_READY]) return;
    rd(R_KEX + KD_KEX_RX_INFO, info);
    check(info[KD_KEX_INFO_LEN+:9] == 9'(lengths[m]) && info[KD_KEX_INFO_TYPE+:8] == 8'(m + 5),
          $sformatf("message %0d info %08x", m, info));
    for (int w = 0; w < (lengths[m] + 3) / 4; w++) begin
      rd(R_KEX + KD_KEX_RX_DATA, word);
      check(word == payload_word(m, w), $sformatf(
            "message %0d word %0d: %08x expected %08x", m, w, word, payload_word(m, w)));
    end
    wr(R_KEX + KD_KEX_CMD, 32'd1 << KD_KEX_CMD_RELEASE);
    $display("message %0d of %0d bytes back at %0t", m, lengths[m], $time);
  endtask

  initial begin
    logic [31:0] value;
    for (int m = 0; m < MESSAGES; m++)
    for (int i = 0; i < 256; i++) payload[m][i] = ($urandom_range(2) == 0) ? 8'h7E : 8'($urandom);
    repeat (4) @(posedge pclk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (10) @(posedge pclk);
    rd(R_VERSION, value);
    check(value == 32'h0001_0002, $sformatf("VERSION %08x", value));
    wr(R_CTRL, CTRL_LOOPBACK);
    load_channel_keys({8{32'h0BAD_F00D}});
    wr(R_KEX + KD_KEX_TX_ID, 32'h1122_3344);
    wr(R_KEX + KD_KEX_RX_ID, 32'h1122_3344);

    // the link comes up with the channel off, then both directions go on
    repeat (60 * WORDS) @(posedge clk);
    rd(R_STATUS, value);
    check(value[0] && !value[1], $sformatf("link not up, STATUS %08x", value));
    link_up = 1;
    repeat (3 * WORDS) @(posedge clk);
    wr(R_KEX + KD_KEX_CTRL, 32'h3);
    for (int m = 0; m < MESSAGES; m++) send(m);
    for (int m = 0; m < MESSAGES; m++) receive(m);

    // counters: every message sent and accepted, nothing dropped, no underrun
    wr(R_CMD, CMD_SNAPSHOT);
    repeat (20) @(posedge pclk);
    for (int c = 0; c < KD_KEX_CNT_NUM; c++) begin
      rd(R_KEX + KD_KEX_CNT_BASE + 8'(4 * c), value);
      if (c == KD_KEX_CNT_TX_SENT || c == KD_KEX_CNT_RX_ACCEPTED)
        check(value == MESSAGES, $sformatf("channel counter %0d reads %0d", c, value));
      else check(value == 0, $sformatf("channel counter %0d reads %0d", c, value));
    end
    check(gcc_passed > 20 && gcc_zeros > 20, $sformatf(
          "channel bytes to the client: %0d passed, %0d zeros", gcc_passed, gcc_zeros));
    $display("client channel bytes: %0d frames passed before the enable, %0d zero after",
             gcc_passed, gcc_zeros);
    if (errors == 0) $display("KD-PASS tb_kex_top");
    else $display("KD-FAIL tb_kex_top: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $error("timeout");
    $display("KD-FAIL tb_kex_top: timeout");
    $finish;
  end

endmodule
