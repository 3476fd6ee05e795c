// Simulation of the receive association proof with its concurrent assertions
module tb_fv_sec_assoc;

  // word positions of a frame that the controller reacts to: the first, the three security
  // overhead words and the last payload word
  localparam int FRAME_WORDS = 5;
  localparam int SOH_WORD = 3;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         cfg_secure = 1'b0;
  logic [  3:0] cfg_mismatch_limit = 4'd3;
  logic         key_ld = 1'b0;
  logic         key_ld_slot = 1'b0;
  logic [ 63:0] key_ld_floor = '0;
  logic         zeroize = 1'b0;
  logic [  1:0] slot_ready = 2'b00;
  logic         word_valid = 1'b0;
  logic         word_good = 1'b1;
  logic         smf_start = 1'b0;
  logic         soh_done = 1'b0;
  logic [  3:0] soh_frame = '0;
  logic         word_soh = 1'b0;
  logic [  3:0] word_frame = '0;
  logic [ 79:0] soh = '0;
  logic [  9:0] soh_bad = '0;
  logic         hash_valid = 1'b0;
  logic [127:0] hash = '0;
  logic         ej0_valid = 1'b0;
  logic [127:0] ej0 = '0;

  wire          dec;
  wire          dec_start;
  wire          dec_slot;
  wire  [ 63:0] dec_ctr;
  wire  [  1:0] state;
  wire          slot_active;
  wire  [ 63:0] floor0;
  wire  [ 63:0] floor1;
  wire          fail_latched;
  wire          ev_pass;
  wire          ev_mismatch;
  wire          ev_replay;
  wire          ev_nokey;
  wire          ev_lost;

  kd_sec_rx_assoc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_secure        (cfg_secure),
      .cfg_mismatch_limit(cfg_mismatch_limit),
      .key_ld            (key_ld),
      .key_ld_slot       (key_ld_slot),
      .key_ld_floor      (key_ld_floor),
      .zeroize           (zeroize),
      .slot_ready        (slot_ready),
      .word_valid        (word_valid),
      .word_good         (word_good),
      .smf_start         (smf_start),
      .soh_done          (soh_done),
      .soh_frame         (soh_frame),
      .soh               (soh),
      .soh_bad           (soh_bad),
      .hash_valid        (hash_valid),
      .hash              (hash),
      .ej0_valid         (ej0_valid),
      .ej0               (ej0),
      .dec               (dec),
      .dec_start         (dec_start),
      .dec_slot          (dec_slot),
      .dec_ctr           (dec_ctr),
      .state             (state),
      .slot_active       (slot_active),
      .floor0            (floor0),
      .floor1            (floor1),
      .fail_latched      (fail_latched),
      .ev_pass           (ev_pass),
      .ev_mismatch       (ev_mismatch),
      .ev_replay         (ev_replay),
      .ev_nokey          (ev_nokey),
      .ev_lost           (ev_lost)
  );

  always #1 clk = !clk;

  // overhead complete one cycle after its last word, as the receive datapath gives it
  always @(posedge clk) begin
    soh_done  <= word_valid && word_good && word_soh;
    soh_frame <= word_frame;
  end

  int passes = 0;
  int mismatches = 0;
  int replays = 0;
  int nokeys = 0;
  int starts = 0;
  int floor_moves = 0;
  logic [63:0] floor_prev[2];

  always @(posedge clk) begin
    if (rst_n) begin
      passes     <= passes + ev_pass;
      mismatches <= mismatches + ev_mismatch;
      replays    <= replays + ev_replay;
      nokeys     <= nokeys + ev_nokey;
      starts     <= starts + dec_start;
      if (floor0 != floor_prev[0] || floor1 != floor_prev[1]) floor_moves <= floor_moves + ev_pass;
    end
    floor_prev[0] <= floor0;
    floor_prev[1] <= floor1;
  end

  // far end: counter per slot, the slot in use, and the last counters sent for replays
  logic [ 63:0] far_ctr         [2] = '{64'd100, 64'd5000};
  logic         far_slot = 1'b0;
  logic [ 63:0] sent_ctr        [4] = '{default: '0};
  logic         sent_slot       [4] = '{default: 1'b0};
  logic [127:0] tag_now = '0;
  logic         tag_good = 1'b0;
  logic         hdr_slot = 1'b0;
  logic [ 63:0] hdr_ctr = '0;
  logic [  1:0] hdr_fault = '0;
  int           frame = 0;
  int           word = 0;

  task automatic gap();
    word_valid <= 1'b0;
    smf_start  <= 1'b0;
    hash_valid <= 1'b0;
    ej0_valid  <= 1'b0;
    key_ld     <= 1'b0;
    zeroize    <= 1'b0;
  endtask

  // a key load of one slot at both ends, with a floor that may be behind or ahead
  task automatic load_key(input logic slot);
    logic [63:0] floor_value;
    case ($urandom_range(
        3
    ))
      0: floor_value = 64'd0;
      1: floor_value = slot ? floor1 : floor0;
      2: floor_value = far_ctr[slot] - 64'd1;
      default: floor_value = far_ctr[slot] + 64'($urandom_range(4));
    endcase
    key_ld       <= 1'b1;
    key_ld_slot  <= slot;
    key_ld_floor <= floor_value;
    far_ctr[slot] = floor_value + 64'd1;
    fork
      begin
        @(posedge clk);
        slot_ready[slot] <= 1'b0;
        repeat ($urandom_range(40, 4)) @(posedge clk);
        slot_ready[slot] <= 1'b1;
      end
    join_none
  endtask

  // overhead of one frame
  function automatic logic [79:0] frame_soh(input int frame_number);
    if (frame_number == 0) return tag_now[127:48];
    if (frame_number == 1) return {tag_now[47:0], 32'h0};
    if (frame_number >= 14) return {4'h1, 3'b000, hdr_slot, hdr_ctr, 8'h00};
    return 80'h0;
  endfunction

  // one word at the current position, then the position moves on
  task automatic send_word();
    word_valid <= 1'b1;
    word_good  <= 1'b1;
    smf_start  <= frame == 0 && word == 0;
    word_soh   <= word == SOH_WORD;
    word_frame <= 4'(frame);
    hash_valid <= 1'b0;
    ej0_valid  <= 1'b0;
    key_ld     <= 1'b0;
    zeroize    <= 1'b0;

    // SMF start: the header sent before decides it, and a new header follows
    if (frame == 0 && word == 0) begin
      sent_ctr  = '{hdr_ctr, sent_ctr[0], sent_ctr[1], sent_ctr[2]};
      sent_slot = '{hdr_slot, sent_slot[0], sent_slot[1], sent_slot[2]};
      if ($urandom_range(9) == 0 && slot_ready[!far_slot]) far_slot = !far_slot;
      hdr_slot = far_slot;
      hdr_ctr = far_ctr[far_slot];
      far_ctr[far_slot] = far_ctr[far_slot] + 64'd1;
      hdr_fault = 2'($urandom_range(15));
      if (hdr_fault == 2'd1) hdr_ctr = {$urandom, $urandom} % (hdr_ctr + 64'd3);
      if (hdr_fault == 2'd2) begin
        hdr_ctr  = sent_ctr[$urandom_range(3)];
        hdr_slot = sent_slot[0];
      end
    end

    if (word == SOH_WORD) begin
      soh_bad <= ($urandom_range(19) == 0) ? 10'h001 : 10'h000;
      soh     <= frame_soh(frame);
      if (frame == 15 && hdr_fault == 2'd3) soh[40] <= !soh[40];
    end
    if (frame == 0 && word == 1) begin
      ej0       <= {$urandom, $urandom, $urandom, $urandom};
      ej0_valid <= 1'b1;
    end
    if (frame == 15 && word == FRAME_WORDS - 1) begin
      hash       <= {$urandom, $urandom, $urandom, $urandom};
      hash_valid <= 1'b1;
      tag_good = $urandom_range(9) != 0;
    end
    if (frame == 0 && word == 0) begin
      tag_now = (hash ^ ej0) ^ {127'h0, !tag_good};
    end

    @(posedge clk);
    word_valid <= 1'b0;
    smf_start  <= 1'b0;
    hash_valid <= 1'b0;
    ej0_valid  <= 1'b0;
    word = word + 1;
    if (word == FRAME_WORDS) begin
      word  = 0;
      frame = (frame + 1) % 16;
    end
  endtask

  initial begin
    int cycle;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    cfg_secure <= 1'b1;
    @(posedge clk);
    load_key(1'b0);
    @(posedge clk);
    load_key(1'b1);
    @(posedge clk);
    gap();
    repeat (50) @(posedge clk);

    for (cycle = 0; cycle < 400000; cycle++) begin
      case ($urandom_range(
          999
      ))
        0, 1: begin
          load_key(1'($urandom_range(1)));
          @(posedge clk);
          gap();
        end
        2: begin
          zeroize <= 1'b1;
          slot_ready <= 2'b00;
          @(posedge clk);
          gap();
          repeat ($urandom_range(100)) @(posedge clk);
          load_key(1'b0);
          @(posedge clk);
          load_key(1'b1);
          @(posedge clk);
          gap();
        end
        3, 4, 5: begin
          word_valid <= 1'b1;
          word_good  <= 1'b0;
          @(posedge clk);
          gap();
          word_good <= 1'b1;
          frame = $urandom_range(15);
          word  = $urandom_range(FRAME_WORDS - 1);
        end
        6: begin
          cfg_secure <= !cfg_secure || $urandom_range(1);
        end
        7: begin
          if (cycle > 200000 && cycle < 200100) begin
            rst_n <= 1'b0;
            @(posedge clk);
            rst_n <= 1'b1;
          end
        end
        default: begin
          if ($urandom_range(3) == 0) begin
            gap();
            @(posedge clk);
          end else begin
            send_word();
          end
        end
      endcase
    end
    gap();
    repeat (10) @(posedge clk);

    $display("%0d starts, %0d passes (%0d moved a floor), %0d mismatches, %0d replays, %0d no key",
             starts, passes, floor_moves, mismatches, replays, nokeys);
    if (passes < 100 || floor_moves < 100 || replays == 0 || mismatches == 0 || nokeys == 0) begin
      $error("traffic too thin to exercise the floors");
    end
    $display("KD-PASS tb_fv_sec_assoc: %0d verdicts", passes + mismatches + replays + nokeys);
    $finish;
  end

endmodule
