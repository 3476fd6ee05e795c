// Simulation of the GHASH proof with its concurrent assertions
module tb_fv_ghs;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         zeroize = 1'b0;
  logic         hkey_valid = 1'b0;
  logic         hkey_slot = 1'b0;
  logic [127:0] hkey = '0;
  wire  [  1:0] slot_ready;
  logic         in_valid = 1'b0;
  logic [  8:0] in_widx = '0;
  logic [319:0] in_data = '0;
  logic         in_start = 1'b0;
  logic         in_end = 1'b0;
  logic         in_abort = 1'b0;
  logic         in_slot = 1'b0;
  logic         aad_valid = 1'b0;
  logic [127:0] aad_data = '0;
  wire          hash_valid;
  wire  [127:0] hash;

  int           smfs = 24;
  int           density = 85;
  int           hashes = 0;
  int           clean = 0;
  int           aborted = 0;
  int           jumped = 0;
  int           reloaded = 0;

  kd_ghs u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .hkey_valid(hkey_valid),
      .hkey_slot (hkey_slot),
      .hkey      (hkey),
      .slot_ready(slot_ready),
      .in_valid  (in_valid),
      .in_widx   (in_widx),
      .in_data   (in_data),
      .in_start  (in_start),
      .in_end    (in_end),
      .in_abort  (in_abort),
      .in_slot   (in_slot),
      .aad_valid (aad_valid),
      .aad_data  (aad_data),
      .hash_valid(hash_valid),
      .hash      (hash)
  );

  always #1 clk = !clk;

  always @(posedge clk) begin
    if (rst_n && hash_valid) hashes <= hashes + 1;
  end

  task automatic idle(input int cycles);
    in_valid   <= 1'b0;
    in_start   <= 1'b0;
    in_end     <= 1'b0;
    in_abort   <= 1'b0;
    aad_valid  <= 1'b0;
    hkey_valid <= 1'b0;
    zeroize    <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic load_hkey(input logic slot);
    hkey_valid <= 1'b1;
    hkey_slot  <= slot;
    hkey       <= {$urandom, $urandom, $urandom, $urandom};
    @(posedge clk);
    hkey_valid <= 1'b0;
  endtask

  // One SMF from word 0 of frame 0. It may be cut by an abort, by a new SMF at a frame boundary
  // (a jump of MFAS), by a zeroize or by a key load, each drawn once per SMF.
  task automatic send_smf();
    int   cut_word;
    int   event_kind;
    logic slot;
    logic smf_clean;
    int   word;
    slot       = slot_ready[1] && (!slot_ready[0] || $urandom_range(1));
    smf_clean  = slot_ready[slot];
    event_kind = $urandom_range(9);
    cut_word   = $urandom_range(16 * 408 - 10, 1);
    if (event_kind == 2) cut_word = 408 * $urandom_range(15, 1);
    word = 0;
    while (word < 15 * 408 + 402) begin
      if ($urandom_range(99) >= density) begin
        idle(1);
        continue;
      end
      if (word == cut_word && event_kind == 1) begin
        in_valid <= 1'b0;
        in_abort <= 1'b1;
        @(posedge clk);
        in_abort <= 1'b0;
        aborted++;
        return;
      end
      if (word == cut_word && event_kind == 2) begin
        jumped++;
        return;
      end
      hkey_valid <= 1'b0;
      zeroize    <= 1'b0;
      if (word == cut_word && event_kind == 3) begin
        hkey_valid <= 1'b1;
        hkey_slot  <= slot;
        hkey       <= {$urandom, $urandom, $urandom, $urandom};
        smf_clean = 1'b0;
        reloaded++;
      end
      if (word == cut_word && event_kind == 4) begin
        hkey_valid <= 1'b1;
        hkey_slot  <= !slot;
        hkey       <= {$urandom, $urandom, $urandom, $urandom};
      end
      in_valid  <= 1'b1;
      in_widx   <= 9'(word % 408);
      in_data   <= {10{$urandom}};
      in_start  <= word == 0;
      in_end    <= word == 15 * 408 + 401;
      in_slot   <= slot;
      aad_valid <= word % 408 == 20 && word / 408 < 11;
      aad_data  <= {$urandom, $urandom, $urandom, $urandom};
      @(posedge clk);
      word++;
    end
    idle(1);
    if (smf_clean && $urandom_range(4) == 0) begin
      // a key load of the other slot while the merge runs
      idle($urandom_range(10));
      load_hkey(!slot);
    end
    idle(6);
    clean += smf_clean;
  endtask

  initial begin
    void'($value$plusargs("SMFS=%d", smfs));
    void'($value$plusargs("DENSITY=%d", density));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    load_hkey(1'b0);
    load_hkey(1'b1);
    wait (slot_ready == 2'b11);
    @(posedge clk);

    for (int smf = 0; smf < smfs; smf++) begin
      if (smf == smfs / 2) begin
        zeroize <= 1'b1;
        @(posedge clk);
        zeroize <= 1'b0;
        load_hkey(1'b0);
        load_hkey(1'b1);
        wait (slot_ready == 2'b11);
        @(posedge clk);
      end
      send_smf();
    end
    idle(20);

    $display("%0d SMFs: %0d clean, %0d aborted, %0d cut by a new SMF, %0d reloaded; %0d hashes",
             smfs, clean, aborted, jumped, reloaded, hashes);
    if (hashes != clean || clean == 0) begin
      $error("%0d hashes for %0d clean SMFs", hashes, clean);
    end
    $display("KD-PASS tb_fv_ghs: %0d hashes", hashes);
    $finish;
  end

endmodule
