// Transmit framing through the lanes and back into receive framing
`timescale 1ns / 1ps
module tb_frm_chain;

  localparam WORDS = 408;
  localparam SB_SOF = 0;
  localparam SB_WIDX = 1;
  localparam SB_MFAS = 10;
  localparam SB_INF = 26;
  localparam SB_INM = 27;
  localparam SB_LALIGN = 28;
  localparam SB_BREAK = 29;
  localparam ALIGN_FRAMES = 30;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  always #1.176 clk = ~clk;

  reg client_valid = 1'b0;
  reg client_sof = 1'b0;
  reg [319:0] client_data = '0;
  wire txg_valid;
  wire [319:0] txg_data;
  wire [69:0] txg_sb;
  wire scr_valid;
  wire [319:0] scr_data;
  wire [69:0] scr_sb;
  wire tx_valid;
  wire [319:0] tx_data;
  wire ne_valid;
  wire [319:0] ne_data;
  wire lrx_valid;
  wire [319:0] lrx_data;
  wire [69:0] lrx_sb;
  wire rx_valid;
  wire [319:0] rx_data;
  wire [69:0] rx_sb;
  wire oof, lof, oom, lom;
  wire ev_sof_err, ev_mfas_err, ev_fas_err;
  wire [19:0] lane_lock;
  wire lane_align;
  wire ev_skew_err, ev_lane_slip, ev_ecc_corr, ev_ecc_uncorr;
  wire [99:0] ev_prbs_err;

  // the scrambled words go straight to the lanes, with no FEC in between
  kd_frm u_frm (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_lof_set  (16'd3),
      .cfg_lof_clr  (16'd3),
      .cfg_lom_set  (16'd3),
      .cfg_lom_clr  (16'd3),
      .txg_in_valid (client_valid),
      .txg_in_sof   (client_sof),
      .txg_in_data  (client_data),
      .txg_out_valid(txg_valid),
      .txg_out_data (txg_data),
      .txg_out_sb   (txg_sb),
      .scr_in_valid (txg_valid),
      .scr_in_data  (txg_data),
      .scr_in_sb    (txg_sb),
      .scr_out_valid(scr_valid),
      .scr_out_data (scr_data),
      .scr_out_sb   (scr_sb),
      .rx_in_valid  (lrx_valid),
      .rx_in_data   (lrx_data),
      .rx_in_sb     (lrx_sb),
      .rx_out_valid (rx_valid),
      .rx_out_data  (rx_data),
      .rx_out_sb    (rx_sb),
      .oof          (oof),
      .lof          (lof),
      .oom          (oom),
      .lom          (lom),
      .ev_sof_err   (ev_sof_err),
      .ev_mfas_err  (ev_mfas_err),
      .ev_fas_err   (ev_fas_err)
  );

  // near-end loopback closes the line inside the transmit unit
  kd_ltx u_ltx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_prbs_en  (1'b0),
      .cfg_lpbk_ne  (1'b1),
      .cfg_lpbk_fe  (1'b0),
      .in_valid     (scr_valid),
      .in_data      (scr_data),
      .in_sb        (scr_sb),
      .line_rx_valid(1'b0),
      .line_rx_data ('0),
      .line_tx_valid(tx_valid),
      .line_tx_data (tx_data),
      .rx_valid     (ne_valid),
      .rx_data      (ne_data)
  );

  kd_lrx u_lrx (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_prbs_en   (1'b0),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .in_valid      (ne_valid),
      .in_data       (ne_data),
      .out_valid     (lrx_valid),
      .out_data      (lrx_data),
      .out_sb        (lrx_sb),
      .lane_lock     (lane_lock),
      .lane_align    (lane_align),
      .ev_skew_err   (ev_skew_err),
      .ev_lane_slip  (ev_lane_slip),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr),
      .ev_prbs_err   (ev_prbs_err)
  );

  int errors = 0;
  int unsigned run_seed;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $error("%s", msg);
  endtask

  // client traffic, MFAS counting from 0xF0
  int unsigned frames_to_send;
  int unsigned words_sent = 0;
  int unsigned valid_pct = 82;
  bit sending = 0;

  always @(posedge clk) begin
    if (sending && words_sent < frames_to_send * WORDS && $urandom_range(99) < valid_pct) begin
      int unsigned f, w;
      f = words_sent / WORDS;
      w = words_sent % WORDS;
      client_valid <= 1'b1;
      client_sof   <= (w == 0);
      client_data  <= {10{$urandom}};
      if (w == 0) client_data[319-48-:8] <= 8'hF0 + f;
      words_sent <= words_sent + 1;
    end else begin
      client_valid <= 1'b0;
      client_sof   <= 1'b0;
    end
  end

  // transmitted frames by MFAS, the receive side looks them up and runs well
  // behind, so every word it needs is already written
  logic [319:0] sent[256][WORDS];
  logic [7:0] txg_mfas;
  always @(posedge clk) begin
    if (txg_valid) begin
      int w;
      w = txg_sb[SB_WIDX+:9];
      if (w == 0) txg_mfas = txg_data[319-48-:8];
      sent[txg_mfas][w] = txg_data;
    end
  end

  // receive: after IF and IM every frame must come back as it was sent
  int frames_back;
  int first_locked;
  int frames_seen;
  bit locked;
  bit bad_frame;
  logic [7:0] rx_mfas;
  always @(posedge clk) begin
    if (rst_n && rx_valid) begin
      int w;
      w = rx_sb[SB_WIDX+:9];
      if (rx_sb[SB_SOF]) begin
        frames_seen++;
        rx_mfas   = rx_data[319-48-:8];
        bad_frame = 0;
        if (!locked && rx_sb[SB_INF] && rx_sb[SB_INM]) begin
          locked = 1;
          first_locked = frames_seen;
        end
      end
      if (locked) begin
        // the multiframe flywheel realigns on the frame that brings IM
        if (!rx_sb[SB_INF] || !rx_sb[SB_INM] || !rx_sb[SB_LALIGN] ||
            (rx_sb[SB_BREAK] && frames_seen != first_locked))
          fail($sformatf("alignment dropped at word %0d: sb %h", w, rx_sb));
        if (rx_sb[SB_MFAS+:8] != rx_mfas)
          fail($sformatf("flywheel MFAS %h against %h received", rx_sb[SB_MFAS+:8], rx_mfas));
        if (rx_data !== sent[rx_mfas][w]) begin
          if (!bad_frame)
            fail($sformatf("MFAS %h word %0d: got %h want %h", rx_mfas, w, rx_data, sent[rx_mfas][w]
                 ));
          bad_frame = 1;
        end
        if (w == WORDS - 1 && !bad_frame) frames_back++;
      end
    end
  end

  int fas_errs_locked;
  always @(posedge clk) if (locked && ev_fas_err) fas_errs_locked++;

  initial begin
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    void'($urandom(run_seed));
    frames_to_send = 70;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    sending = 1;
    wait (words_sent == frames_to_send * WORDS);
    repeat (300) @(posedge clk);
    if (!locked) fail("receive framing never reached IF and IM");
    else if (first_locked > ALIGN_FRAMES)
      fail($sformatf("IF and IM only at frame %0d", first_locked));
    if (frames_back < frames_to_send - ALIGN_FRAMES - 2)
      fail($sformatf("only %0d frames came back whole", frames_back));
    if (oof || lof || oom || lom)
      fail($sformatf("oof lof oom lom %b%b%b%b at the end", oof, lof, oom, lom));
    if (fas_errs_locked != 0) fail($sformatf("%0d FAS errors after alignment", fas_errs_locked));
    $display("chain: IF and IM from received frame %0d, %0d frames back as sent", first_locked,
             frames_back);
    if (errors == 0) $display("KD-PASS tb_frm_chain");
    else $display("KD-FAIL tb_frm_chain errors=%0d", errors);
    $finish;
  end

endmodule
