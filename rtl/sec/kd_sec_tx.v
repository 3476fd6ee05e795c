// Transmit association controller. Every SMF announced by a header in
// frames 14-15 of the SMF before it is encrypted in counter mode while its
// words wait KD_AES_DEPTH cycles for their keystream, and its tag is sent in
// frames 0-1 of the next SMF. SMFs without a header or a ready slot leave
// as ODU-LCK, and a break ends the SMF in progress without a tag.
module kd_sec_tx (
    clk,
    rst_n,
    cfg_secure,
    cfg_aid,
    cfg_slot,
    inj_tag,
    inj_ecc_single,
    inj_ecc_double,
    key_ld,
    key_ld_slot,
    key_ld_ctr,
    zeroize,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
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
    slot_active,
    slot_in_use,
    ctr0,
    ctr1,
    ev_smf,
    ev_break,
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
  input wire cfg_slot;
  input wire inj_tag;
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  input wire key_ld;
  input wire key_ld_slot;
  input wire [KD_CTR_W-1:0] key_ld_ctr;
  input wire zeroize;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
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
  output wire slot_active;
  output reg [KD_SLOTS-1:0] slot_in_use;
  output wire [KD_CTR_W-1:0] ctr0;
  output wire [KD_CTR_W-1:0] ctr1;
  output reg ev_smf;
  output reg ev_break;
  output wire ev_ecc_corr;
  output wire ev_ecc_uncorr;

  localparam DEPTH = KD_AES_DEPTH + 1;
  localparam BLK_IDX_W = 16;

  // word treatment
  localparam [1:0] MODE_PASS = 2'd0;
  localparam [1:0] MODE_ENC = 2'd1;
  localparam [1:0] MODE_LCK = 2'd2;

  // input fields
  wire [KD_WIDX_W-1:0] in_widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [3:0] in_frame = in_sb[KD_SB_MFAS_LSB+:4];
  wire in_break = in_sb[KD_SB_BREAK];
  wire [KD_RIDX_W-1:0] in_rw = kd_row_word(in_widx);
  wire in_smf_start = in_valid && (in_widx == 9'd0) && (in_frame == 4'd0);
  wire in_hdr_frame = (in_frame == KD_HDR_FRAME0[3:0]) || (in_frame == KD_HDR_FRAME1[3:0]);

  // counters and slots
  reg [KD_CTR_W-1:0] tx_ctr[0:1];
  reg tx_act_slot;
  reg tx_hdr_valid;
  reg tx_hdr_slot;
  reg [KD_CTR_W-1:0] tx_hdr_ctr;
  reg tx_hdr_decided;

  // SMF in progress at the input
  reg tx_smf_on;
  reg tx_smf_slot;
  reg [KD_CTR_W-1:0] tx_smf_ctr;
  reg [BLK_IDX_W-1:0] tx_smf_blk;
  reg tx_break_prev;

  assign slot_active = tx_act_slot;
  assign ctr0 = tx_ctr[0];
  assign ctr1 = tx_ctr[1];

  // header choice: the requested slot if ready, else the old one if ready
  wire hdr_pick_cfg = slot_ready[cfg_slot];
  wire hdr_pick_old = slot_ready[tx_act_slot];
  wire hdr_pick_ok = hdr_pick_cfg || hdr_pick_old;
  wire hdr_pick_slot = hdr_pick_cfg ? cfg_slot : tx_act_slot;
  wire hdr_take = in_valid && cfg_secure && in_hdr_frame && !tx_hdr_decided;

  // both slots incremented ahead of the slot select
  wire [KD_CTR_W-1:0] tx_ctr0_p1 = kd_sec_inc64(tx_ctr[0]);
  wire [KD_CTR_W-1:0] tx_ctr1_p1 = kd_sec_inc64(tx_ctr[1]);

  // SMF state seen by this word
  wire start_ok = tx_hdr_valid && slot_ready[tx_hdr_slot] && !zeroize;
  wire cur_on = in_smf_start ? start_ok : tx_smf_on;
  wire cur_slot = in_smf_start ? tx_hdr_slot : tx_smf_slot;
  wire [KD_CTR_W-1:0] cur_ctr = in_smf_start ? tx_hdr_ctr : tx_smf_ctr;
  wire [BLK_IDX_W-1:0] cur_blk = in_smf_start ? KD_CTR_FIRST[BLK_IDX_W-1:0] : tx_smf_blk;
  wire cur_key_lost = key_ld && (key_ld_slot == cur_slot);
  wire cur_enc = cur_on && slot_ready[cur_slot] && !cur_key_lost && !in_break && !zeroize;

  reg [1:0] in_mode;
  always @(*) begin
    if (!cfg_secure || in_break) in_mode = MODE_PASS;
    else if (cur_enc) in_mode = MODE_ENC;
    else in_mode = MODE_LCK;
  end

  // counter blocks for this word
  wire [KD_AES_LANES-1:0] in_lanes = (in_valid && in_mode == MODE_ENC) ? kd_sec_lanes(
      in_rw
  ) : 3'b000;
  wire in_j0 = in_valid && in_mode == MODE_ENC && in_smf_start;
  wire [1:0] in_nblk = {1'b0, in_lanes[0]} + {1'b0, in_lanes[1]} + {1'b0, in_lanes[2]};
  wire [BLK_IDX_W-1:0] blk_first = cur_blk;
  wire [BLK_IDX_W-1:0] blk_second = cur_blk + 16'd1;
  wire [BLK_IDX_W-1:0] blk_third = cur_blk + 16'd2;

  reg [BLK_IDX_W-1:0] lane_blk[0:2];
  always @(*) begin
    if (in_rw == 7'd0) begin
      lane_blk[0] = KD_CTR_J0[BLK_IDX_W-1:0];
      lane_blk[1] = blk_first;
      lane_blk[2] = blk_second;
    end else begin
      lane_blk[0] = blk_first;
      lane_blk[1] = blk_second;
      lane_blk[2] = blk_third;
    end
  end

  // input side state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_ctr[0] <= {KD_CTR_W{1'b0}};
      tx_ctr[1] <= {KD_CTR_W{1'b0}};
      tx_act_slot <= 1'b0;
      tx_hdr_valid <= 1'b0;
      tx_hdr_slot <= 1'b0;
      tx_hdr_ctr <= {KD_CTR_W{1'b0}};
      tx_hdr_decided <= 1'b0;
      tx_smf_on <= 1'b0;
      tx_smf_slot <= 1'b0;
      tx_smf_ctr <= {KD_CTR_W{1'b0}};
      tx_smf_blk <= {BLK_IDX_W{1'b0}};
      tx_break_prev <= 1'b0;
      ev_smf <= 1'b0;
      ev_break <= 1'b0;
    end else begin
      ev_smf   <= 1'b0;
      ev_break <= 1'b0;

      // SMF progress
      if (in_valid) begin
        tx_break_prev <= in_break;
        ev_break <= in_break && !tx_break_prev;
        if (in_smf_start) begin
          tx_smf_slot <= tx_hdr_slot;
          tx_smf_ctr <= tx_hdr_ctr;
          tx_hdr_valid <= 1'b0;
          tx_hdr_decided <= 1'b0;
          ev_smf <= cfg_secure && cur_enc;
        end
        tx_smf_on  <= cfg_secure && cur_enc;
        tx_smf_blk <= cur_blk + {{(BLK_IDX_W - 2) {1'b0}}, in_nblk};
      end

      // header for the next SMF takes its slot's counter value
      if (hdr_take) begin
        tx_hdr_decided <= 1'b1;
        if (hdr_pick_ok) begin
          tx_hdr_valid <= 1'b1;
          tx_hdr_slot <= hdr_pick_slot;
          tx_hdr_ctr <= tx_ctr[hdr_pick_slot];
          tx_ctr[hdr_pick_slot] <= hdr_pick_slot ? tx_ctr1_p1 : tx_ctr0_p1;
          tx_act_slot <= hdr_pick_slot;
        end
      end

      // A key load withdraws a header naming its slot, because the counter
      // it carries may come again under the new key.
      if (key_ld) begin
        tx_ctr[key_ld_slot] <= key_ld_ctr;
        if (tx_hdr_valid && tx_hdr_slot == key_ld_slot) tx_hdr_valid <= 1'b0;
        if (hdr_take && hdr_pick_ok && hdr_pick_slot == key_ld_slot) tx_hdr_valid <= 1'b0;
        if (cur_slot == key_ld_slot) tx_smf_on <= 1'b0;
      end

      if (zeroize || !cfg_secure) begin
        tx_hdr_valid <= 1'b0;
        tx_smf_on <= 1'b0;
      end
    end
  end

  // AES requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aes_blk_valid <= 3'b000;
      aes_blk_slot  <= 3'b000;
    end else begin
      aes_blk_valid <= in_lanes | {2'b00, in_j0};
      aes_blk_slot  <= {3{cur_slot}};
    end
  end

  always @(posedge clk) begin
    aes_blk_ctr[127:0]   <= {cfg_aid, cur_ctr, 16'h0000, lane_blk[0]};
    aes_blk_ctr[255:128] <= {cfg_aid, cur_ctr, 16'h0000, lane_blk[1]};
    aes_blk_ctr[383:256] <= {cfg_aid, cur_ctr, 16'h0000, lane_blk[2]};
  end

  // KD_AES_LAT is a second copy of the keystream latency, used outside the
  // engine, so a mismatch with the engine's depth stops elaboration here.
  generate
    if (KD_AES_LAT != KD_AES_DEPTH) begin : g_latency_check
      kd_sec_aes_latency_mismatch u_latency_check ();
    end
  endgenerate

  // delay line to meet the keystream, the treatment in flops and the word in the buffer
  reg                 dl_valid[0:DEPTH-1];
  reg     [      1:0] dl_mode [0:DEPTH-1];
  reg                 dl_slot [0:DEPTH-1];
  integer             k;

  // Zeroize, or a load of the slot a word was encrypted under, turns that
  // word into LCK, because its keystream may come from round keys that are
  // being cleared or rewritten.
  reg     [DEPTH-1:0] dl_kill;
  always @(*) begin
    for (k = 0; k < DEPTH; k = k + 1)
    dl_kill[k] = dl_mode[k] == MODE_ENC && (zeroize || (key_ld && key_ld_slot == dl_slot[k]));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        dl_valid[k] <= 1'b0;
        dl_mode[k]  <= MODE_PASS;
        dl_slot[k]  <= 1'b0;
      end
    end else begin
      dl_valid[0] <= in_valid;
      dl_mode[0]  <= in_mode;
      dl_slot[0]  <= cur_slot;
      for (k = 1; k < DEPTH; k = k + 1) begin
        dl_valid[k] <= dl_valid[k-1];
        dl_mode[k]  <= dl_kill[k-1] ? MODE_LCK : dl_mode[k-1];
        dl_slot[k]  <= dl_slot[k-1];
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

  // output stage fields
  wire ot_valid = dl_valid[DEPTH-1];
  wire [KD_AES_LANES-1:0] ot_need;
  wire ot_ks_ok = &(aes_ks_valid | ~ot_need);

  // A word taken in bypass that reaches the output after secure mode was
  // set leaves as LCK, because nothing may leave in clear once it is on.
  wire ot_late_secure = cfg_secure && dl_mode[DEPTH-1] == MODE_PASS && !ot_sb[KD_SB_BREAK];
  wire ot_to_lck = dl_kill[DEPTH-1] || (dl_mode[DEPTH-1] == MODE_ENC && !ot_ks_ok) || ot_late_secure;
  wire [1:0] ot_mode_ks = ot_to_lck ? MODE_LCK : dl_mode[DEPTH-1];

  // An uncorrectable word leaves as LCK and ends the GHASH of its SMF. Its
  // keystream is still consumed, or the carry would hand a used block to
  // the next word.
  wire [1:0] ot_mode = ot_ecc_bad ? MODE_LCK : ot_mode_ks;
  wire [KD_WIDX_W-1:0] ot_widx = ot_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [3:0] ot_frame = ot_sb[KD_SB_MFAS_LSB+:4];
  wire [KD_RIDX_W-1:0] ot_rw = kd_row_word(ot_widx);
  assign ot_need = kd_sec_lanes(ot_rw) | {2'b00, ot_widx == 9'd0 && ot_frame == 4'd0};
  wire [1:0] ot_row = kd_sec_row(ot_widx);
  wire ot_smf_start = ot_valid && ot_widx == 9'd0 && ot_frame == 4'd0;
  wire ot_smf_end = ot_valid && ot_widx == 9'd401 && ot_frame == 4'd15;
  wire ot_enc = ot_valid && ot_mode == MODE_ENC;

  // keystream, with the block that straddles into the next word
  reg [KD_BLK_W/2-1:0] ot_carry;
  wire [KD_BLK_W-1:0] ks_lane0 = aes_ks[KD_BLK_W-1:0];
  wire [KD_BLK_W/2-1:0] ks_carry_next = aes_ks[2*KD_BLK_W+:KD_BLK_W/2];
  wire [KD_WORD_W-1:0] ot_ks_word = kd_sec_ks_word(ot_rw[0], ot_carry, aes_ks);
  wire [KD_WORD_W-1:0] ot_pay_bits = kd_sec_bits(kd_sec_pay_mask(ot_rw));
  wire [KD_WORD_W-1:0] ot_lck_bits = kd_sec_bits(kd_sec_lck_mask(ot_row, ot_rw));
  wire [KD_WORD_W-1:0] ot_soh_bits = kd_sec_bits(kd_sec_soh_mask(ot_widx));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ot_carry <= 64'h0;
    else if (ot_valid && ot_mode_ks == MODE_ENC && !ot_rw[0]) ot_carry <= ks_carry_next;
  end

  // tag state
  reg [KD_BLK_W-1:0] ot_ej0;
  reg [KD_BLK_W-1:0] ot_ej0_tag;
  reg ot_ghs_on;
  reg ot_hash_wait;
  reg ot_tag_ok;
  reg ot_tag_carried;
  reg [KD_BLK_W-1:0] ot_tag;
  reg ot_inj_pend;
  reg [KD_CTR_W-1:0] ot_smf_ctr;
  reg ot_smf_slot;
  reg ot_tag_slot;

  // security overhead of the frame at the output
  wire ot_hdr_frame = (ot_frame == KD_HDR_FRAME0[3:0]) || (ot_frame == KD_HDR_FRAME1[3:0]);
  reg [8*KD_SOH_BYTES-1:0] ot_soh;
  always @(*) begin
    ot_soh = 80'h0;
    if (cfg_secure) begin
      if (ot_frame == KD_TAG_FRAME0[3:0] && ot_tag_ok) ot_soh = ot_tag[127:48];
      else if (ot_frame == KD_TAG_FRAME1[3:0] && ot_tag_ok) ot_soh = {ot_tag[47:0], 32'h0};
      else if (ot_hdr_frame && tx_hdr_valid)
        ot_soh = {KD_HDR_VERSION, 3'b000, tx_hdr_slot, tx_hdr_ctr, KD_SEC_HDR_RESERVED};
    end
  end

  // output word
  reg [KD_WORD_W-1:0] ot_word;
  always @(*) begin
    ot_word = ot_in;
    if (ot_mode == MODE_ENC) ot_word = ot_in ^ (ot_ks_word & ot_pay_bits);
    else if (ot_mode == MODE_LCK)
      ot_word = (ot_in & ~ot_lck_bits) | ({40{KD_LCK_BYTE}} & ot_lck_bits);
    ot_word = (ot_word & ~ot_soh_bits) | kd_sec_soh_place(ot_widx, ot_soh);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= ot_valid;
  end

  always @(posedge clk) begin
    out_data <= ot_word;
    out_sb   <= ot_sb;
  end

  // AAD, the header of this SMF last
  kd_sec_tx_aad u_aad (
      .clk       (clk),
      .rst_n     (rst_n),
      .word_valid(ot_enc && (ot_smf_start || ot_ghs_on)),
      .smf_start (ot_smf_start),
      .widx      (ot_widx),
      .frame     (ot_frame),
      .pm_bytes  (ot_in[319-8*KD_PM_TTI_BYTE-:16]),
      .opu_bytes (ot_in[319-8*KD_OPU_OH_BYTE-:16]),
      .hdr       ({KD_HDR_VERSION, 3'b000, ot_smf_slot, ot_smf_ctr, KD_SEC_HDR_RESERVED}),
      .aad_valid (ghs_aad_valid),
      .aad_data  (ghs_aad_data)
  );

  // GHASH feed, AAD and tag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghs_in_valid <= 1'b0;
      ghs_in_start <= 1'b0;
      ghs_in_end <= 1'b0;
      ghs_in_abort <= 1'b0;
      ghs_in_slot <= 1'b0;
      ot_ghs_on <= 1'b0;
      ot_hash_wait <= 1'b0;
      ot_tag_ok <= 1'b0;
      ot_tag_carried <= 1'b0;
      ot_inj_pend <= 1'b0;
      ot_smf_slot <= 1'b0;
      ot_tag_slot <= 1'b0;
    end else begin
      ghs_in_valid <= 1'b0;
      ghs_in_start <= 1'b0;
      ghs_in_end   <= 1'b0;
      ghs_in_abort <= 1'b0;
      if (inj_tag) ot_inj_pend <= 1'b1;

      if (ot_smf_start && ot_enc) begin
        ot_ghs_on <= 1'b1;
        ot_smf_slot <= tx_smf_slot;
        ghs_in_start <= 1'b1;
        ghs_in_slot <= dl_slot[DEPTH-1];
        ghs_in_valid <= 1'b1;
      end else if (ot_ghs_on && ot_valid) begin
        if (ot_enc) begin
          ghs_in_valid <= 1'b1;
          if (ot_smf_end) begin
            ghs_in_end <= 1'b1;
            ot_ghs_on <= 1'b0;
            ot_hash_wait <= 1'b1;
            ot_tag_slot <= ot_smf_slot;
            ot_tag_carried <= 1'b0;
          end
        end else begin
          ghs_in_abort <= 1'b1;
          ot_ghs_on <= 1'b0;
        end
      end

      // the tag waits for frames 0 and 1 of the next SMF
      if (ghs_hash_valid && ot_hash_wait) begin
        ot_hash_wait <= 1'b0;
        ot_tag_ok <= 1'b1;
        ot_inj_pend <= 1'b0;
      end
      if (ot_valid && ot_widx == 9'd306 && ot_frame == KD_TAG_FRAME1[3:0]) ot_tag_ok <= 1'b0;

      // A break leaves the tag alone, because a broken SMF never ends its
      // GHASH and the tag held is that of the complete SMF before. A grid
      // move can skip frame 1, so a tag still held at a second SMF start is
      // dropped there instead.
      if (ot_smf_start) begin
        ot_tag_carried <= 1'b1;
        if (ot_tag_carried) begin
          ot_hash_wait <= 1'b0;
          ot_tag_ok <= 1'b0;
        end
      end

      if (zeroize || !cfg_secure) begin
        if (ot_ghs_on) ghs_in_abort <= 1'b1;
        ot_ghs_on <= 1'b0;
        ot_hash_wait <= 1'b0;
        ot_tag_ok <= 1'b0;
      end
    end
  end

  // Slots that still carry a header, words, a GHASH or a tag. Management refuses a load of the
  // slot switched away from until its bit clears, which is in the cycle after the tag word left.
  reg     [KD_SLOTS-1:0] tx_use_now;
  integer                stage;
  always @(*) begin
    tx_use_now = {KD_SLOTS{1'b0}};
    if (tx_hdr_valid) tx_use_now[tx_hdr_slot] = 1'b1;
    if (tx_smf_on) tx_use_now[tx_smf_slot] = 1'b1;
    for (stage = 0; stage < DEPTH; stage = stage + 1)
    if (dl_valid[stage] && dl_mode[stage] == MODE_ENC) tx_use_now[dl_slot[stage]] = 1'b1;
    if (ot_ghs_on) tx_use_now[ot_smf_slot] = 1'b1;
    if (ot_hash_wait || ot_tag_ok) tx_use_now[ot_tag_slot] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_in_use <= {KD_SLOTS{1'b0}};
    else slot_in_use <= tx_use_now;
  end

  always @(posedge clk) begin
    ghs_in_widx <= ot_widx;
    ghs_in_data <= ot_word;
    if (ot_smf_start && ot_enc) begin
      ot_ej0 <= ks_lane0;
      ot_smf_ctr <= tx_smf_ctr;
    end
    if (ot_smf_end && ot_enc) ot_ej0_tag <= ot_ej0;
    if (ghs_hash_valid && ot_hash_wait) ot_tag <= ghs_hash ^ ot_ej0_tag ^ {127'h0, ot_inj_pend};
  end

endmodule
