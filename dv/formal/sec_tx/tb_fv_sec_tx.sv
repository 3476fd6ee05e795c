// Simulation of the transmit counter allocation proof with its concurrent assertion
module tb_fv_sec_tx;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         cfg_secure = 1'b1;
  logic [ 31:0] cfg_aid = 32'h0000_5eed;
  logic         cfg_slot = 1'b0;
  logic         key_ld = 1'b0;
  logic         key_ld_slot = 1'b0;
  logic [ 63:0] key_ld_ctr = '0;
  logic         zeroize = 1'b0;
  logic         in_valid = 1'b0;
  logic [ 69:0] in_sb = '0;
  logic [  1:0] slot_ready = 2'b00;
  logic [  1:0] loaded = 2'b00;
  wire          out_valid;
  wire  [319:0] out_data;
  wire  [ 69:0] out_sb;
  wire  [  2:0] aes_blk_valid;
  wire  [383:0] aes_blk_ctr;
  wire  [  2:0] aes_blk_slot;
  wire          ev_smf;
  wire          ev_break;

  int           frames = 600;
  int           density = 90;
  int           smfs = 0;
  int           breaks = 0;

  kd_sec_tx u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_secure    (cfg_secure),
      .cfg_aid       (cfg_aid),
      .cfg_slot      (cfg_slot),
      .inj_tag       (1'b0),
      .key_ld        (key_ld),
      .key_ld_slot   (key_ld_slot),
      .key_ld_ctr    (key_ld_ctr),
      .zeroize       (zeroize),
      .in_valid      (in_valid),
      .in_data       (320'd0),
      .in_sb         (in_sb),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .slot_ready    (slot_ready),
      .aes_blk_valid (aes_blk_valid),
      .aes_blk_ctr   (aes_blk_ctr),
      .aes_blk_slot  (aes_blk_slot),
      .aes_ks_valid  (3'b111),
      .aes_ks        (384'd0),
      .ghs_in_valid  (),
      .ghs_in_widx   (),
      .ghs_in_data   (),
      .ghs_in_start  (),
      .ghs_in_end    (),
      .ghs_in_abort  (),
      .ghs_in_slot   (),
      .ghs_aad_valid (),
      .ghs_aad_data  (),
      .ghs_hash_valid(1'b0),
      .ghs_hash      (128'd0),
      .slot_active   (),
      .slot_in_use   (),
      .ctr0          (),
      .ctr1          (),
      .ev_smf        (ev_smf),
      .ev_break      (ev_break)
  );

  always #1 clk = !clk;

  always @(posedge clk) begin
    if (rst_n) begin
      smfs   <= smfs + ev_smf;
      breaks <= breaks + ev_break;
    end
  end

  // Key slots as the AES unit gives them: a load clears the slot, which is ready some cycles later.
  task automatic load_key(input logic slot, input logic [63:0] ctr);
    key_ld      <= 1'b1;
    key_ld_slot <= slot;
    key_ld_ctr  <= ctr;
    loaded[slot] = 1'b1;
    @(posedge clk);
    key_ld <= 1'b0;
    slot_ready[slot] <= 1'b0;
    fork
      begin
        repeat ($urandom_range(200, 20)) @(posedge clk);
        if (loaded[slot]) slot_ready[slot] <= 1'b1;
      end
    join_none
  endtask

  // Frames of 408 words in MFAS order. A jump of MFAS breaks the SMF up to the next SMF start, as
  // the frame generator does. Key loads, switches, zeroize and a reset come between words.
  initial begin
    int   mfas;
    logic brk;
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("DENSITY=%d", density));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    load_key(1'b0, 64'd100);
    load_key(1'b1, 64'd9000);
    mfas = 0;
    brk  = 1'b0;
    for (int frame = 0; frame < frames; frame++) begin
      if ($urandom_range(29) == 0) begin
        mfas = $urandom_range(15);
        brk  = 1'b1;
      end else begin
        mfas = (mfas + 1) % 16;
      end
      if (mfas == 0 && $urandom_range(9) != 0) brk = 1'b0;
      if ($urandom_range(19) == 0) cfg_slot <= !cfg_slot;
      if (frame == frames / 2) begin
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        slot_ready = 2'b00;
        loaded = 2'b00;
        load_key(1'b0, 64'd100);
        load_key(1'b1, 64'd9000);
      end
      for (int word = 0; word < 408; word++) begin
        while ($urandom_range(
            99
        ) >= density) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        case ($urandom_range(
            20000
        ))
          0, 1, 2: begin
            in_valid <= 1'b0;
            load_key(1'($urandom_range(1)), {$urandom, $urandom} % 64'd20000);
          end
          3: begin
            in_valid <= 1'b0;
            zeroize <= 1'b1;
            slot_ready <= 2'b00;
            loaded = 2'b00;
            @(posedge clk);
            zeroize <= 1'b0;
            load_key(1'b0, 64'd200);
            load_key(1'b1, 64'd300);
          end
          default: ;
        endcase
        in_valid <= 1'b1;
        in_sb <= {40'd0, brk, 3'b111, 8'd0, 8'(mfas), 9'(word), word == 0};
        @(posedge clk);
      end
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);

    $display("%0d frames, %0d SMFs encrypted, %0d breaks, %0d counter blocks", frames, smfs,
             breaks, u_dut.u_fv_sva.requests);
    if (smfs < 10 || breaks == 0) $error("traffic too thin");
    $display("KD-PASS tb_fv_sec_tx: %0d SMFs", smfs);
    $finish;
  end

endmodule
