// Receive security datapath. It reads the security overhead of every frame
// for the association logic, decrypts each SMF that logic accepts while the
// words wait KD_AES_DEPTH cycles for their keystream, and hands the received
// ciphertext and AAD to the GHASH unit. SMFs that are not decrypted leave as
// received, and the overhead bytes always leave as zero.
module kd_sec_rx (
    clk,
    rst_n,
    cfg_secure,
    cfg_aid,
    cfg_ais_on_fail,
    cfg_mismatch_limit,
    key_ld,
    key_ld_slot,
    key_ld_floor,
    zeroize,
    inj_ecc_single,
    inj_ecc_double,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    ais_req,
    slot_ready,
    aes_blk_valid,
    aes_blk_ctr,
    aes_blk_slot,
    aes_ks_valid,
    aes_ks,
    ghs_in_valid,
    ghs_in_widx,
    ghs_in_data,
    ghs_in_start,
    ghs_in_end,
    ghs_in_abort,
    ghs_in_slot,
    ghs_aad_valid,
    ghs_aad_data,
    ghs_hash_valid,
    ghs_hash,
    state,
    slot_active,
    floor0,
    floor1,
    ev_pass,
    ev_mismatch,
    ev_replay,
    ev_nokey,
    ev_lost,
    ev_ecc_corr,
    ev_ecc_uncorr
);

  `include "kd_sec_defs.vh"
  /* verilator lint_off UNUSEDPARAM */
  `include "kd_aes.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cfg_secure;
  input wire [KD_AID_W-1:0] cfg_aid;
  input wire cfg_ais_on_fail;
  input wire [3:0] cfg_mismatch_limit;
  input wire key_ld;
  input wire key_ld_slot;
  input wire [KD_CTR_W-1:0] key_ld_floor;
  input wire zeroize;
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  output reg ais_req;
  input wire [KD_SLOTS-1:0] slot_ready;
  output reg [KD_AES_LANES-1:0] aes_blk_valid;
  output reg [KD_AES_LANES*KD_BLK_W-1:0] aes_blk_ctr;
  output reg [KD_AES_LANES-1:0] aes_blk_slot;
  input wire [KD_AES_LANES-1:0] aes_ks_valid;
  input wire [KD_AES_LANES*KD_BLK_W-1:0] aes_ks;
  output reg ghs_in_valid;
  output reg [KD_WIDX_W-1:0] ghs_in_widx;
  output reg [KD_WORD_W-1:0] ghs_in_data;
  output reg ghs_in_start;
  output reg ghs_in_end;
  output reg ghs_in_abort;
  output reg ghs_in_slot;
  output wire ghs_aad_valid;
  output wire [KD_BLK_W-1:0] ghs_aad_data;
  input wire ghs_hash_valid;
  input wire [KD_BLK_W-1:0] ghs_hash;
  output wire [1:0] state;
  output wire slot_active;
  output wire [KD_CTR_W-1:0] floor0;
  output wire [KD_CTR_W-1:0] floor1;
  output wire ev_pass;
  output wire ev_mismatch;
  output wire ev_replay;
  output wire ev_nokey;
  output wire ev_lost;
  output wire ev_ecc_corr;
  output wire ev_ecc_uncorr;

  localparam DEPTH = KD_AES_DEPTH + 1;
  localparam BLK_IDX_W = 16;

  // input fields
  wire [KD_WIDX_W-1:0] in_widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [3:0] in_frame = in_sb[KD_SB_MFAS_LSB+:4];
  wire [1:0] in_bad_w0 = in_sb[KD_SB_BAD_LSB+KD_SB_BAD_W-1-KD_SOH_W0_BYTE-:2];
  wire [1:0] in_bad_w1 = in_sb[KD_SB_BAD_LSB+KD_SB_BAD_W-1-KD_SOH_W1_BYTE-:2];
  wire [5:0] in_bad_w2 = in_sb[KD_SB_BAD_LSB+KD_SB_BAD_W-1-KD_SOH_W2_BYTE-:6];
  wire in_good = in_sb[KD_SB_INF] && in_sb[KD_SB_INM] && in_sb[KD_SB_LALIGN] && !in_sb[KD_SB_BREAK];
  wire [KD_RIDX_W-1:0] in_rw = kd_row_word(in_widx);
  wire in_smf_start = in_valid && in_good && in_widx == 9'd0 && in_frame == 4'd0;
  wire in_smf_end = in_widx == 9'd401 && in_frame == 4'd15;

  // security overhead and its flags, gathered over a frame
  reg [31:0] rx_soh_acc;
  reg [3:0] rx_soh_bad_acc;
  reg rx_soh_done;
  reg [3:0] rx_soh_frame;
  reg [8*KD_SOH_BYTES-1:0] rx_soh;
  reg [KD_SOH_BYTES-1:0] rx_soh_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_soh_done  <= 1'b0;
      rx_soh_frame <= 4'd0;
    end else begin
      rx_soh_done  <= in_valid && in_good && in_widx == KD_SOH_W2[8:0];
      rx_soh_frame <= in_frame;
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_widx == KD_SOH_W0[8:0]) begin
      rx_soh_acc[31:16]   <= in_data[319-8*KD_SOH_W0_BYTE-:16];
      rx_soh_bad_acc[3:2] <= in_bad_w0;
    end
    if (in_valid && in_widx == KD_SOH_W1[8:0]) begin
      rx_soh_acc[15:0] <= in_data[319-8*KD_SOH_W1_BYTE-:16];
      rx_soh_bad_acc[1:0] <= in_bad_w1;
    end
    rx_soh <= {rx_soh_acc, in_data[319-8*KD_SOH_W2_BYTE-:48]};
    rx_soh_bad <= {rx_soh_bad_acc, in_bad_w2};
  end

  // An SMF with an uncorrectable word in the delay buffer has its tag
  // flagged as bad when the rest of it arrives in frame 1, so its verdict
  // fails as a mismatch that does not count toward the limit.
  reg ot_ecc_smf;
  reg ot_ecc_last;
  wire rx_tag_frame1 = rx_soh_frame == KD_TAG_FRAME1[3:0];
  wire [KD_SOH_BYTES-1:0] rx_soh_bad_all = rx_soh_bad | {{6{ot_ecc_last && rx_tag_frame1}}, 4'h0};

  // association
  wire as_dec;
  wire as_dec_start;
  wire as_dec_slot;
  wire [KD_CTR_W-1:0] as_dec_ctr;
  wire as_fail;
  reg ot_ej0_valid;
  reg [KD_BLK_W-1:0] ot_ej0;

  kd_sec_rx_assoc u_assoc (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_secure        (cfg_secure),
      .cfg_mismatch_limit(cfg_mismatch_limit),
      .key_ld            (key_ld),
      .key_ld_slot       (key_ld_slot),
      .key_ld_floor      (key_ld_floor),
      .zeroize           (zeroize),
      .slot_ready        (slot_ready),
      .word_valid        (in_valid),
      .word_good         (in_good),
      .smf_start         (in_smf_start),
      .soh_done          (rx_soh_done),
      .soh_frame         (rx_soh_frame),
      .soh               (rx_soh),
      .soh_bad           (rx_soh_bad_all),
      .hash_valid        (ghs_hash_valid),
      .hash              (ghs_hash),
      .ej0_valid         (ot_ej0_valid),
      .ej0               (ot_ej0),
      .dec               (as_dec),
      .dec_start         (as_dec_start),
      .dec_slot          (as_dec_slot),
      .dec_ctr           (as_dec_ctr),
      .state             (state),
      .slot_active       (slot_active),
      .floor0            (floor0),
      .floor1            (floor1),
      .fail_latched      (as_fail),
      .ev_pass           (ev_pass),
      .ev_mismatch       (ev_mismatch),
      .ev_replay         (ev_replay),
      .ev_nokey          (ev_nokey),
      .ev_lost           (ev_lost)
  );

  // counter blocks, laid out as on transmit
  reg [BLK_IDX_W-1:0] rx_blk;
  wire [BLK_IDX_W-1:0] cur_blk = as_dec_start ? KD_CTR_FIRST[BLK_IDX_W-1:0] : rx_blk;
  wire [KD_AES_LANES-1:0] in_lanes = as_dec ? kd_sec_lanes(in_rw) : 3'b000;
  wire [1:0] in_nblk = {1'b0, in_lanes[0]} + {1'b0, in_lanes[1]} + {1'b0, in_lanes[2]};

  reg [BLK_IDX_W-1:0] lane_blk[0:2];
  always @(*) begin
    if (in_rw == 7'd0) begin
      lane_blk[0] = KD_CTR_J0[BLK_IDX_W-1:0];
      lane_blk[1] = cur_blk;
      lane_blk[2] = cur_blk + 16'd1;
    end else begin
      lane_blk[0] = cur_blk;
      lane_blk[1] = cur_blk + 16'd1;
      lane_blk[2] = cur_blk + 16'd2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_blk <= {BLK_IDX_W{1'b0}};
      aes_blk_valid <= 3'b000;
      aes_blk_slot <= 3'b000;
    end else begin
      if (as_dec) rx_blk <= cur_blk + {{(BLK_IDX_W - 2) {1'b0}}, in_nblk};
      aes_blk_valid <= in_lanes | {2'b00, as_dec_start};
      aes_blk_slot  <= {3{as_dec_slot}};
    end
  end

  always @(posedge clk) begin
    aes_blk_ctr[127:0]   <= {cfg_aid, as_dec_ctr, 16'h0000, lane_blk[0]};
    aes_blk_ctr[255:128] <= {cfg_aid, as_dec_ctr, 16'h0000, lane_blk[1]};
    aes_blk_ctr[383:256] <= {cfg_aid, as_dec_ctr, 16'h0000, lane_blk[2]};
  end

  // GHASH over the received ciphertext
  // Only zeroize or a load of the hashed SMF's own slot ends it. A load of
  // the standby slot can fall in a gap between words and must pass unseen.
  reg  rx_ghs_on;
  wire rx_ghs_key_gone = zeroize || (key_ld && key_ld_slot == ghs_in_slot);
  wire rx_ghs_stop = rx_ghs_on && !as_dec && (in_valid || rx_ghs_key_gone || !cfg_secure);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ghs_on <= 1'b0;
      ghs_in_valid <= 1'b0;
      ghs_in_start <= 1'b0;
      ghs_in_end <= 1'b0;
      ghs_in_abort <= 1'b0;
      ghs_in_slot <= 1'b0;
    end else begin
      ghs_in_valid <= as_dec;
      ghs_in_start <= as_dec_start;
      ghs_in_end   <= as_dec && in_smf_end;
      ghs_in_abort <= rx_ghs_stop;
      if (as_dec_start) ghs_in_slot <= as_dec_slot;
      if (as_dec) rx_ghs_on <= !in_smf_end;
      else if (rx_ghs_stop) rx_ghs_on <= 1'b0;
    end
  end

  always @(posedge clk) begin
    ghs_in_widx <= in_widx;
    ghs_in_data <= in_data;
  end

  kd_sec_tx_aad u_aad (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(as_dec),
      .smf_start (as_dec_start),
      .widx      (in_widx),
      .frame     (in_frame),
      .pm_bytes  (in_data[319-8*KD_PM_TTI_BYTE-:16]),
      .opu_bytes (in_data[319-8*KD_OPU_OH_BYTE-:16]),
      .hdr       ({KD_HDR_VERSION, 3'b000, as_dec_slot, as_dec_ctr, KD_SEC_HDR_RESERVED}),
      .aad_valid (ghs_aad_valid),
      .aad_data  (ghs_aad_data)
  );

  // KD_AES_LAT is a second copy of the keystream latency, used outside the
  // engine, so a mismatch with the engine's depth stops elaboration here.
  generate
    if (KD_AES_LAT != KD_AES_DEPTH) begin : g_latency_check
      kd_sec_aes_latency_mismatch u_latency_check ();
    end
  endgenerate

  // delay line to meet the keystream, the decision in flops and the word in the buffer
  reg dl_valid[0:DEPTH-1];
  reg dl_dec[0:DEPTH-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        dl_valid[k] <= 1'b0;
        dl_dec[k]   <= 1'b0;
      end
    end else begin
      dl_valid[0] <= in_valid;
      dl_dec[0]   <= as_dec;
      for (k = 1; k < DEPTH; k = k + 1) begin
        dl_valid[k] <= dl_valid[k-1];
        dl_dec[k]   <= dl_dec[k-1];
      end
    end
  end

  wire [KD_WORD_W-1:0] ot_in;
  wire [KD_SB_W-1:0] ot_sb;
  wire ot_ecc_bad;

  kd_sec_dly #(
      .LAG(DEPTH)
  ) u_dly (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .in_sb         (in_sb),
      .inj_ecc_single(inj_ecc_single),
      .inj_ecc_double(inj_ecc_double),
      .rd_valid      (dl_valid[DEPTH-2]),
      .out_data      (ot_in),
      .out_sb        (ot_sb),
      .out_single    (ev_ecc_corr),
      .out_double    (ot_ecc_bad)
  );

  assign ev_ecc_uncorr = ot_ecc_bad;

  // output stage
  wire ot_valid = dl_valid[DEPTH-1];
  wire [KD_WIDX_W-1:0] ot_widx = ot_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [3:0] ot_frame = ot_sb[KD_SB_MFAS_LSB+:4];
  wire [KD_RIDX_W-1:0] ot_rw = kd_row_word(ot_widx);
  wire ot_start = ot_widx == 9'd0 && ot_frame == 4'd0;
  wire [KD_AES_LANES-1:0] ot_need = kd_sec_lanes(ot_rw) | {2'b00, ot_start};
  wire ot_dec = ot_valid && dl_dec[DEPTH-1] && (&(aes_ks_valid | ~ot_need));

  reg [KD_BLK_W/2-1:0] ot_carry;
  wire [KD_BLK_W-1:0] ks_lane0 = aes_ks[KD_BLK_W-1:0];
  wire [KD_BLK_W/2-1:0] ks_carry_next = aes_ks[2*KD_BLK_W+:KD_BLK_W/2];
  wire [KD_WORD_W-1:0] ot_ks_word = kd_sec_ks_word(ot_rw[0], ot_carry, aes_ks);
  wire [KD_WORD_W-1:0] ot_pay_bits = kd_sec_bits(kd_sec_pay_mask(ot_rw));
  wire [KD_WORD_W-1:0] ot_soh_bits = kd_sec_bits(kd_sec_soh_mask(ot_widx));
  wire [KD_WORD_W-1:0] ot_ais_bits = kd_sec_bits(kd_sec_lck_mask(kd_sec_row(ot_widx), ot_rw));
  wire [KD_WORD_W-1:0] ot_clear = ot_dec ? ot_in ^ (ot_ks_word & ot_pay_bits) : ot_in;

  // an uncorrectable word leaves with the ODU-AIS pattern in its ODU bytes
  wire [KD_WORD_W-1:0] ot_word = (ot_ecc_bad ? ot_clear | ot_ais_bits : ot_clear) & ~ot_soh_bits;

  // uncorrectable words of the SMF leaving, and of the one before
  wire ot_good = ot_sb[KD_SB_INF] && ot_sb[KD_SB_INM] && ot_sb[KD_SB_LALIGN] && !ot_sb[KD_SB_BREAK];
  wire ot_smf_first = ot_valid && ot_good && ot_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ot_ecc_smf  <= 1'b0;
      ot_ecc_last <= 1'b0;
    end else if (ot_smf_first) begin
      ot_ecc_smf  <= ot_ecc_bad;
      ot_ecc_last <= ot_ecc_smf;
    end else if (ot_ecc_bad) begin
      ot_ecc_smf <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ot_carry <= 64'h0;
      ot_ej0_valid <= 1'b0;
      out_valid <= 1'b0;
      ais_req <= 1'b0;
    end else begin
      if (ot_dec && !ot_rw[0]) ot_carry <= ks_carry_next;
      ot_ej0_valid <= ot_dec && ot_start;
      out_valid <= ot_valid;

      // failure action: after a failed verdict, and on every undecrypted word
      if (ot_valid) ais_req <= cfg_secure && cfg_ais_on_fail && (as_fail || !ot_dec);
      else ais_req <= cfg_secure && cfg_ais_on_fail && (as_fail || ais_req);
    end
  end

  always @(posedge clk) begin
    if (ot_dec && ot_start) ot_ej0 <= ks_lane0;
    out_data <= ot_word;
    out_sb   <= ot_sb;
  end

endmodule
