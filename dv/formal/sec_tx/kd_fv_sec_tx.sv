// Formal harness for transmit counter allocation: no counter block twice under one key
module kd_fv_sec_tx (
    input wire        clk,
    input wire        rst_n_in,
    input wire        cfg_secure,
    input wire [31:0] cfg_aid,
    input wire        cfg_slot,
    input wire        inj_tag,
    input wire        key_ld,
    input wire        key_ld_slot,
    input wire [63:0] key_ld_ctr,
    input wire        zeroize,
    input wire        in_valid,
    input wire        in_break,
    input wire        frame_restart,
    input wire [ 3:0] next_frame,
    input wire [ 1:0] ready_rise,
    input wire [ 2:0] aes_ks_valid,
    input wire        ghs_hash_valid,
    input wire [31:0] track_aid_in,
    input wire [63:0] track_ctr_in,
    input wire        track_slot_in
);

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  wire        rst_n = started_q && rst_n_in;

  // one key slot, AID and multiframe counter, chosen freely and then held
  reg  [31:0] track_aid_q;
  reg  [63:0] track_ctr_q;
  reg         track_slot_q;

  always @(posedge clk) begin
    if (!started_q) begin
      track_aid_q  <= track_aid_in;
      track_ctr_q  <= track_ctr_in;
      track_slot_q <= track_slot_in;
    end
  end

  // Words of whole frames in order, as the transmit frame generator gives them. MFAS counts up
  // by one a frame. A jump of MFAS or a frame that restarts early breaks the SMF, and the break
  // holds up to the next SMF start. Breaks may also come at any other time.
  reg  [8:0] widx_q;
  reg  [3:0] frame_q;
  reg        break_q;
  wire       frame_start = widx_q == 9'd0;
  wire       jump = frame_start && next_frame != frame_q + 4'd1;
  wire [3:0] frame = frame_start ? next_frame : frame_q;
  wire       smf_first = frame_start && next_frame == 4'd0 && !jump;
  wire       word_break = in_break || jump || (break_q && !smf_first);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      widx_q  <= 9'd0;
      frame_q <= 4'hf;
      break_q <= 1'b0;
    end else if (in_valid) begin
      widx_q  <= (widx_q == 9'd407 || frame_restart) ? 9'd0 : widx_q + 9'd1;
      frame_q <= frame;
      break_q <= (word_break && !smf_first) || frame_restart;
    end
  end

  wire [69:0] in_sb = {40'd0, word_break, 3'b111, 8'd0, 4'd0, frame, widx_q, widx_q == 9'd0};

  // Key slots as the AES unit gives them: not ready after a reset, a zeroize or a load of the
  // slot, and ready at any later cycle once a key has been loaded since.
  reg  [ 1:0] loaded_q;
  reg  [ 1:0] slot_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q   <= 2'b00;
      slot_ready <= 2'b00;
    end else if (zeroize) begin
      loaded_q   <= 2'b00;
      slot_ready <= 2'b00;
    end else begin
      slot_ready <= slot_ready | (ready_rise & loaded_q);
      if (key_ld) begin
        loaded_q[key_ld_slot]   <= 1'b1;
        slot_ready[key_ld_slot] <= 1'b0;
      end
    end
  end

  wire         out_valid;
  wire [319:0] out_data;
  wire [ 69:0] out_sb;
  wire [  2:0] aes_blk_valid;
  wire [383:0] aes_blk_ctr;
  wire [  2:0] aes_blk_slot;

  kd_sec_tx u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_secure    (cfg_secure),
      .cfg_aid       (cfg_aid),
      .cfg_slot      (cfg_slot),
      .inj_tag       (inj_tag),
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
      .aes_ks_valid  (aes_ks_valid),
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
      .ghs_hash_valid(ghs_hash_valid),
      .ghs_hash      (128'd0),
      .slot_active   (),
      .slot_in_use   (),
      .ctr0          (),
      .ctr1          (),
      .ev_smf        (),
      .ev_break      ()
  );

  // A key is replaced long before its 2^64 multiframe counters run out, and an SMF of 16 frames
  // never reaches the end of the 16-bit block index (the frame generator breaks any longer one).
  always @* begin
    assume (u_dut.tx_ctr[0] != {64{1'b1}} && u_dut.tx_ctr[1] != {64{1'b1}});
    assume (u_dut.tx_smf_blk < 16'd15240);
  end

  // Requests for the tracked slot, AID and counter at the AES input. Their block indexes must rise
  // strictly from request to request, so no counter block comes twice. A key load of the slot, a
  // zeroize or a reset starts a new key, under which the counter may come again. Requests of the
  // load cycle still use the old key.
  wire    [ 2:0] lane_hit;
  wire    [15:0] lane_blk   [0:2];
  reg            order_ok;
  reg            any_hit;
  reg     [15:0] top_blk;
  reg            used_q;
  reg     [15:0] last_blk_q;
  integer        scan;

  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      assign lane_hit[lane] = aes_blk_valid[lane] && aes_blk_slot[lane] == track_slot_q &&
          aes_blk_ctr[128*lane+:128] == {track_aid_q, track_ctr_q, 16'h0000, lane_blk[lane]};
      assign lane_blk[lane] = aes_blk_ctr[128*lane+:16];
    end
  endgenerate

  always @* begin
    order_ok = 1'b1;
    any_hit  = used_q;
    top_blk  = last_blk_q;
    for (scan = 0; scan < 3; scan = scan + 1) begin
      if (lane_hit[scan]) begin
        if (any_hit && lane_blk[scan] <= top_blk) order_ok = 1'b0;
        any_hit = 1'b1;
        top_blk = lane_blk[scan];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= 1'b0;
      last_blk_q <= 16'd0;
    end else if (zeroize || (key_ld && key_ld_slot == track_slot_q)) begin
      used_q <= 1'b0;
    end else if (lane_hit != 3'd0) begin
      used_q     <= 1'b1;
      last_blk_q <= top_blk;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_blocks_rise : assert (order_ok);
    end
    c_counter_used : cover (rst_n && used_q && u_dut.tx_smf_on && lane_hit != 3'd0);
  end


  // Helper invariants for the induction, each proved with the rest. Once the counter has been
  // used under the slot, the slot's next counter, a pending header and the SMF in progress all
  // lie beyond it.
  wire [63:0] slot_ctr = u_dut.tx_ctr[track_slot_q];
  wire        smf_tracked = u_dut.tx_smf_on && u_dut.tx_smf_slot == track_slot_q;
  wire        hdr_tracked = u_dut.tx_hdr_valid && u_dut.tx_hdr_slot == track_slot_q;

  always @(posedge clk) begin
    if (rst_n && used_q) begin
      h_slot_counter : assert (slot_ctr > track_ctr_q);
      h_header : assert (!hdr_tracked || u_dut.tx_hdr_ctr > track_ctr_q);
      h_smf :
      assert (!smf_tracked || u_dut.tx_smf_ctr > track_ctr_q ||
                      (u_dut.tx_smf_ctr == track_ctr_q && u_dut.tx_smf_blk > last_blk_q));
    end
    if (rst_n && hdr_tracked) begin
      h_header_counter : assert (slot_ctr > u_dut.tx_hdr_ctr);
    end
    if (rst_n && smf_tracked) begin
      h_smf_counter :
      assert (slot_ctr > u_dut.tx_smf_ctr && (!hdr_tracked || u_dut.tx_hdr_ctr > u_dut.tx_smf_ctr));
    end
  end

endmodule
