// Line transmit into line receive, with the lanes crossed on the way
`timescale 1ns / 1ps
module tb_ltx_lrx;

  localparam WORDS = 408;
  localparam FRAME_BYTES = 16320;
  localparam LANES = 20;
  localparam SB_SOF = 0;
  localparam SB_WIDX = 1;
  localparam SB_FNUM = 18;
  localparam SB_LALIGN = 28;
  localparam LOCK_FRAMES = 30;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // reset falls just after time zero, so that it resets the random start state before the
  // first clock edge
  initial #0.1 rst_n = 1'b0;
  always #1.176 clk = ~clk;

  reg in_valid = 1'b0;
  reg [319:0] in_data = '0;
  reg [69:0] in_sb = '0;
  wire tx_valid;
  wire [319:0] tx_data;
  reg [319:0] crossed;
  wire unused_rx_valid;
  wire [319:0] unused_rx_data;
  wire out_valid;
  wire [319:0] out_data;
  wire [69:0] out_sb;
  wire [19:0] lane_lock;
  wire lane_align;
  wire ev_skew_err, ev_lane_slip, ev_ecc_corr, ev_ecc_uncorr;
  wire [99:0] ev_prbs_err;

  kd_ltx u_ltx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_prbs_en  (1'b0),
      .cfg_lpbk_ne  (1'b0),
      .cfg_lpbk_fe  (1'b0),
      .in_valid     (in_valid),
      .in_data      (in_data),
      .in_sb        (in_sb),
      .line_rx_valid(1'b0),
      .line_rx_data ('0),
      .line_tx_valid(tx_valid),
      .line_tx_data (tx_data),
      .rx_valid     (unused_rx_valid),
      .rx_data      (unused_rx_data)
  );

  // physical lane p of the receiver carries transmit lane perm[p]
  int perm[LANES];
  always @* begin
    for (int p = 0; p < LANES; p++) crossed[16*p+:16] = tx_data[16*perm[p]+:16];
  end

  kd_lrx u_lrx (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_prbs_en   (1'b0),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .in_valid      (tx_valid),
      .in_data       (crossed),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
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

  // frame f: FAS with OA2, then a hash of run, frame and byte
  function automatic byte unsigned frame_byte(int unsigned f, int unsigned b);
    int unsigned x;
    if (b < 3) return 8'hF6;
    if (b < 6) return 8'h28;
    x = run_seed ^ (f * 32'h9E3779B1) ^ (b * 32'h85EBCA77);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    x = x ^ (x >> 15);
    return x[7:0];
  endfunction

  int unsigned valid_pct;
  int unsigned frames_to_send;
  int unsigned words_sent;
  bit sending = 0;

  always @(posedge clk) begin
    if (sending && words_sent < frames_to_send * WORDS && (valid_pct >= 100 || $urandom_range(
            99
        ) < valid_pct)) begin
      int unsigned f, w;
      f = words_sent / WORDS;
      w = words_sent % WORDS;
      in_valid <= 1'b1;
      for (int i = 0; i < 40; i++) in_data[319-8*i-:8] <= frame_byte(f, 40 * w + i);
      in_sb <= '0;
      in_sb[SB_SOF] <= (w == 0);
      in_sb[SB_WIDX+:9] <= w[8:0];
      words_sent <= words_sent + 1;
    end else begin
      in_valid <= 1'b0;
    end
  end

  // receive monitor: once aligned, every word must match the frame its
  // frame number names (frame numbers here stay below 240)
  bit aligned_seen;
  int frames_checked;
  bit frame_bad;
  int first_aligned_frame;
  int widx_expect;

  always @(posedge clk) begin
    if (sending && out_valid) begin
      if (out_sb[SB_LALIGN]) begin
        int unsigned f, w;
        f = out_sb[SB_FNUM+:8];
        w = out_sb[SB_WIDX+:9];
        if (!aligned_seen) begin
          aligned_seen = 1;
          first_aligned_frame = f;
          widx_expect = w;
        end
        if (w != widx_expect) fail($sformatf("word index %0d, want %0d", w, widx_expect));
        widx_expect = (w + 1) % WORDS;
        if (out_sb[SB_SOF] != (w == 0)) fail($sformatf("sof on word %0d", w));
        for (int i = 0; i < 40; i++) begin
          if (out_data[319-8*i-:8] !== frame_byte(f, 40 * w + i)) begin
            frame_bad = 1;
            fail($sformatf(
                 "frame %0d word %0d byte %0d: got %h want %h",
                 f,
                 w,
                 i,
                 out_data[319-8*i-:8],
                 frame_byte(
                     f, 40 * w + i
                 )
                 ));
            break;
          end
        end
        if (w == WORDS - 1) begin
          if (!frame_bad) frames_checked++;
          frame_bad = 0;
        end
      end else if (aligned_seen) begin
        fail("lane alignment lost on a clean line");
      end
    end
  end

  task automatic run(string name, int unsigned frames, int unsigned pct);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    aligned_seen = 0;
    frames_checked = 0;
    frame_bad = 0;
    valid_pct = pct;
    frames_to_send = frames;
    words_sent = 0;
    sending = 1;
    wait (words_sent == frames * WORDS);
    repeat (200) @(posedge clk);
    sending = 0;
    if (!aligned_seen) fail($sformatf("%s: never aligned", name));
    else if (first_aligned_frame > LOCK_FRAMES)
      fail($sformatf("%s: aligned only at frame %0d", name, first_aligned_frame));
    if (frames_checked < frames - LOCK_FRAMES - 2)
      fail($sformatf("%s: only %0d whole frames checked", name, frames_checked));
    $display("%s at %0d%% valid: aligned from frame %0d, %0d whole frames equal", name, pct,
             first_aligned_frame, frames_checked);
  endtask

  initial begin
    int unsigned frames;
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 60;
    for (int p = 0; p < LANES; p++) perm[p] = p;
    run("lanes in order", frames, 100);
    for (int p = 0; p < LANES; p++) perm[p] = LANES - 1 - p;
    run("lanes reversed", frames, 82);
    perm.shuffle();
    run("lanes shuffled", frames, 82);
    if (errors == 0) $display("KD-PASS tb_ltx_lrx");
    else $display("KD-FAIL tb_ltx_lrx errors=%0d", errors);
    $finish;
  end

endmodule
