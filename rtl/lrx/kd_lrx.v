// Line receive. Every physical lane is bit-aligned and locked on its lane
// marker, and writes its words into a deskew buffer at the line position it
// has learned. Once all 20 lanes hold distinct logical lanes within the skew
// limit, one read pointer walks the buffers behind the most delayed lane, and
// the reorder stage rebuilds the frame words from them. Each lane word is
// stored with a feed mark, and a word read with any mark clear leaves
// unaligned.
module kd_lrx (
    clk,
    rst_n,
    cfg_prbs_en,
    inj_ecc_single,
    inj_ecc_double,
    in_valid,
    in_data,
    out_valid,
    out_data,
    out_sb,
    lane_lock,
    lane_align,
    ev_skew_err,
    ev_lane_slip,
    ev_ecc_corr,
    ev_ecc_uncorr,
    ev_prbs_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_lrx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = KD_LANES;
  localparam ADDR_W = KD_DESKEW_ADDR_W;
  localparam PRBS_ERR_W = KD_PRBS_ERR_W;

  input wire clk;
  input wire rst_n;
  input wire cfg_prbs_en;
  input wire inj_ecc_single;
  input wire inj_ecc_double;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  output wire out_valid;
  output wire [KD_WORD_W-1:0] out_data;
  output wire [KD_SB_W-1:0] out_sb;
  output wire [LANES-1:0] lane_lock;
  output wire lane_align;
  output wire ev_skew_err;
  output wire ev_lane_slip;
  output reg ev_ecc_corr;
  output reg ev_ecc_uncorr;
  output wire [PRBS_ERR_W*LANES-1:0] ev_prbs_err;

  // The input is used without an input register, because the line transmit
  // unit drives it straight from flops and the latency budget is tight.
  wire                 valid_s0 = in_valid;
  wire [KD_WORD_W-1:0] data_s0 = in_data;

  // write position of the word in stage 1
  reg                  valid_s1;
  reg  [LRX_POS_W-1:0] wpos_s1;
  reg  [   ADDR_W-1:0] waddr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      wpos_s1  <= {LRX_POS_W{1'b0}};
      waddr_s1 <= {ADDR_W{1'b0}};
    end else begin
      valid_s1 <= valid_s0;
      if (valid_s0) begin
        wpos_s1  <= lrx_pos_inc(wpos_s1);
        waddr_s1 <= waddr_s1 + 1'b1;
      end
    end
  end

  // lanes
  wire [           2*LANES-1:0] lane_state;
  wire [KD_LANE_ID_W*LANES-1:0] lane_id;
  wire [   LRX_POS_W*LANES-1:0] lane_offset;
  wire [      ADDR_W*LANES-1:0] lane_offset_addr;
  wire [             LANES-1:0] lane_req_relock;
  wire [             LANES-1:0] lane_req_confirm;
  wire [             LANES-1:0] lane_hunt_event;
  wire [             LANES-1:0] lane_hit_event;
  wire [             LANES-1:0] lane_miss_event;
  wire [             LANES-1:0] lane_lock_old;
  wire [ LRX_FRAME_W*LANES-1:0] lane_last_fas;
  wire [       LRX_FRAME_W-1:0] commit_last_fas;
  wire [             LANES-1:0] demote;
  wire [LRX_OFFSET_W*LANES-1:0] cand_bitoff;
  wire [    KD_LLM_W*LANES-1:0] cand_llm;
  wire [   LRX_POS_W*LANES-1:0] cand_wpos;
  wire [   KD_LANE_W*LANES-1:0] aligned_s1;
  wire [             LANES-1:0] feed_s1;
  wire [             LANES-1:0] commit;
  wire                          commit_relock;
  wire [      LRX_OFFSET_W-1:0] commit_bitoff;
  wire [         LRX_POS_W-1:0] commit_offset;
  wire [      KD_LANE_ID_W-1:0] commit_lane_id;
  wire [         LRX_POS_W-1:0] commit_fas_pos;
  wire [          KD_LLM_W-1:0] commit_llm;
  wire [             LANES-1:0] take_cand;
  wire [             LANES-1:0] take_confirm;
  wire                          group_loss;
  wire                          cut;
  wire                          last_hit;
  wire                          old_back;
  wire                          aligned;
  wire [         LRX_POS_W-1:0] read_offset;
  wire [  PRBS_ERR_W*LANES-1:0] prbs_bits;
  wire [             LANES-1:0] overflow_s3;
  wire [             LANES-1:0] prbs_valid;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kd_lrx_lane u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_valid       (valid_s0),
          .in_word        (data_s0[KD_LANE_W*lane+:KD_LANE_W]),
          .valid_s1       (valid_s1),
          .wpos_s1        (wpos_s1),
          .commit         (commit[lane]),
          .commit_relock  (commit_relock),
          .commit_bitoff  (commit_bitoff),
          .commit_offset  (commit_offset),
          .commit_lane_id (commit_lane_id),
          .commit_fas_pos (commit_fas_pos),
          .commit_llm     (commit_llm),
          .commit_last_fas(commit_last_fas),
          .demote         (demote[lane]),
          .take_cand      (take_cand[lane]),
          .take_confirm   (take_confirm[lane]),
          .group_loss     (group_loss),
          .cut            (cut),
          .last_hit       (last_hit),
          .old_back       (old_back),
          .state          (lane_state[2*lane+:2]),
          .lane_id        (lane_id[KD_LANE_ID_W*lane+:KD_LANE_ID_W]),
          .offset         (lane_offset[LRX_POS_W*lane+:LRX_POS_W]),
          .offset_addr    (lane_offset_addr[ADDR_W*lane+:ADDR_W]),
          .req_relock     (lane_req_relock[lane]),
          .req_confirm    (lane_req_confirm[lane]),
          .hunt_event     (lane_hunt_event[lane]),
          .hit_event      (lane_hit_event[lane]),
          .miss_event     (lane_miss_event[lane]),
          .lock_old       (lane_lock_old[lane]),
          .last_fas       (lane_last_fas[LRX_FRAME_W*lane+:LRX_FRAME_W]),
          .cand_bitoff    (cand_bitoff[LRX_OFFSET_W*lane+:LRX_OFFSET_W]),
          .cand_llm       (cand_llm[KD_LLM_W*lane+:KD_LLM_W]),
          .cand_wpos      (cand_wpos[LRX_POS_W*lane+:LRX_POS_W]),
          .aligned_s1     (aligned_s1[KD_LANE_W*lane+:KD_LANE_W]),
          .feed_s1        (feed_s1[lane])
      );

      assign lane_lock[lane] = (lane_state[2*lane+:2] != LRX_HUNT);

      kd_prbs31_chk u_prbs (
          .clk      (clk),
          .rst_n    (rst_n),
          .step     (valid_s0 && cfg_prbs_en),
          .word     (data_s0[KD_LANE_W*lane+:KD_LANE_W]),
          .err_bits (prbs_bits[PRBS_ERR_W*lane+:PRBS_ERR_W]),
          .err_valid(prbs_valid[lane])
      );

      assign ev_prbs_err[PRBS_ERR_W*lane+:PRBS_ERR_W] =
          prbs_valid[lane] ? prbs_bits[PRBS_ERR_W*lane+:PRBS_ERR_W] : {PRBS_ERR_W{1'b0}};
    end
  endgenerate

  // lock arbiter
  kd_lrx_lock u_lock (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_s1        (valid_s1),
      .frame_s1        (wpos_s1[LRX_POS_W-1:LRX_WORD_W]),
      .lane_state      (lane_state),
      .lane_id         (lane_id),
      .lane_offset     (lane_offset),
      .lane_req_relock (lane_req_relock),
      .lane_req_confirm(lane_req_confirm),
      .lane_hunt_event (lane_hunt_event),
      .lane_hit_event  (lane_hit_event),
      .lane_miss_event (lane_miss_event),
      .lane_lock_old   (lane_lock_old),
      .lane_last_fas   (lane_last_fas),
      .lane_overflow   (overflow_s3),
      .cand_bitoff     (cand_bitoff),
      .cand_llm        (cand_llm),
      .cand_wpos       (cand_wpos),
      .commit          (commit),
      .commit_relock   (commit_relock),
      .commit_bitoff   (commit_bitoff),
      .commit_offset   (commit_offset),
      .commit_lane_id  (commit_lane_id),
      .commit_fas_pos  (commit_fas_pos),
      .commit_llm      (commit_llm),
      .commit_last_fas (commit_last_fas),
      .demote          (demote),
      .take_cand       (take_cand),
      .take_confirm    (take_confirm),
      .group_loss      (group_loss),
      .cut             (cut),
      .last_hit        (last_hit),
      .old_back        (old_back),
      .aligned         (aligned),
      .read_offset     (read_offset),
      .ev_skew_err     (ev_skew_err),
      .ev_lane_slip    (ev_lane_slip)
  );

  assign lane_align = aligned;

  // read position, 408 is 24 modulo 128
  wire [ADDR_W-1:0] read_offset_addr = read_offset[ADDR_W-1:0] +
      {read_offset[LRX_WORD_W+2:LRX_WORD_W], 4'd0} + {read_offset[LRX_WORD_W+3:LRX_WORD_W], 3'd0};

  reg valid_s2;
  reg aligned_s2;
  reg [LRX_POS_W-1:0] rpos_s2;
  reg [ADDR_W-1:0] raddr_s2;

  // A lost write can be read back in the very next cycle, before the loss of
  // alignment reaches the read side, so the overflow also clears the
  // alignment of the word in flight and of the next one.
  wire overflow_any = (overflow_s3 != {LANES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2   <= 1'b0;
      aligned_s2 <= 1'b0;
    end else begin
      valid_s2   <= valid_s1;
      aligned_s2 <= aligned && !overflow_any;
    end
  end

  // Reads stop while the group is not aligned. This gives every bank of the
  // buffers free cycles, so writes held back by a read drain even on a line
  // valid on every cycle.
  wire read_s2 = valid_s2 && aligned_s2;

  always @(posedge clk) begin
    rpos_s2  <= lrx_pos_add(wpos_s1, read_offset);
    raddr_s2 <= waddr_s1 + read_offset_addr;
  end

  // Error insertion waits for lane alignment, because only then is the word
  // that carries it counted, and it is given again when alignment ends
  // before that word was read. A double error waits for a single one in
  // flight, which it would otherwise overwrite in the same word.
  reg  inj_single_wait;
  reg  inj_single_sent;
  reg  inj_double_wait;
  reg  inj_double_sent;
  wire inj_single_send = inj_single_wait && aligned;
  wire inj_double_send = inj_double_wait && aligned && !inj_single_wait && !inj_single_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_single_wait <= 1'b0;
      inj_single_sent <= 1'b0;
      inj_double_wait <= 1'b0;
      inj_double_sent <= 1'b0;
    end else begin
      inj_single_wait <= inj_ecc_single || (inj_single_wait && !inj_single_send) ||
          (inj_single_sent && !ev_ecc_corr && !aligned);
      inj_single_sent <= inj_single_send || (inj_single_sent && !ev_ecc_corr && aligned);
      inj_double_wait <= inj_ecc_double || (inj_double_wait && !inj_double_send) ||
          (inj_double_sent && !ev_ecc_uncorr && !aligned);
      inj_double_sent <= inj_double_send || (inj_double_sent && !ev_ecc_uncorr && aligned);
    end
  end

  // deskew buffers
  wire [KD_LANE_W*LANES-1:0] lanes_s4;
  wire [          LANES-1:0] err_single_s4;
  wire [          LANES-1:0] err_double_s4;
  wire [          LANES-1:0] feed_s4;

  kd_lrx_deskew u_deskew (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_s1        (valid_s1),
      .waddr_s1        (waddr_s1),
      .lane_write      (lane_lock),
      .lane_offset_addr(lane_offset_addr),
      .lane_data_s1    (aligned_s1),
      .lane_feed_s1    (feed_s1),
      .inj_ecc_single  (inj_single_send),
      .inj_ecc_double  (inj_double_send),
      .read_s2         (read_s2),
      .raddr_s2        (raddr_s2),
      .data_s4         (lanes_s4),
      .feed_s4         (feed_s4),
      .err_single_s4   (err_single_s4),
      .err_double_s4   (err_double_s4),
      .overflow_s3     (overflow_s3)
  );

  // increment slot, the logical lane less the frame rotation
  reg                              valid_s3;
  reg                              aligned_s3;
  reg                              valid_s4;
  reg                              aligned_s4;
  reg     [         LRX_POS_W-1:0] rpos_s3;
  reg     [         LRX_POS_W-1:0] rpos_s4;
  reg     [KD_LANE_ID_W*LANES-1:0] slot_s3;
  reg     [       LANES*LANES-1:0] select_s4;
  wire    [      KD_LANE_ID_W-1:0] rotation_s2 = lrx_mod20(rpos_s2[LRX_POS_W-1:LRX_WORD_W]);
  integer                          lane_idx;
  integer                          slot_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3      <= 1'b0;
      aligned_s3    <= 1'b0;
      valid_s4      <= 1'b0;
      aligned_s4    <= 1'b0;
      ev_ecc_corr   <= 1'b0;
      ev_ecc_uncorr <= 1'b0;
    end else begin
      valid_s3      <= valid_s2;
      aligned_s3    <= aligned_s2 && !overflow_any;
      valid_s4      <= valid_s3;
      aligned_s4    <= aligned_s3;
      ev_ecc_corr   <= valid_s4 && aligned_s4 && (err_single_s4 != {LANES{1'b0}});
      ev_ecc_uncorr <= valid_s4 && aligned_s4 && (err_double_s4 != {LANES{1'b0}});
    end
  end

  always @(posedge clk) begin
    rpos_s3 <= rpos_s2;
    rpos_s4 <= rpos_s3;
    for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin
      if (lane_id[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] >= rotation_s2) begin
        slot_s3[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] <=
            lane_id[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] - rotation_s2;
      end else begin
        slot_s3[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] <=
            lane_id[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] + LANES[KD_LANE_ID_W-1:0] - rotation_s2;
      end
      for (slot_idx = 0; slot_idx < LANES; slot_idx = slot_idx + 1) begin
        select_s4[LANES*slot_idx+lane_idx] <=
            (slot_s3[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] == slot_idx[KD_LANE_ID_W-1:0]);
      end
    end
  end

  // reorder and transpose
  wire fed_s4 = aligned_s4 && (feed_s4 == {LANES{1'b1}});

  kd_lrx_reorder u_reorder (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_s4  (valid_s4),
      .aligned_s4(fed_s4),
      .rpos_s4   (rpos_s4),
      .select_s4 (select_s4),
      .lanes_s4  (lanes_s4),
      .out_valid (out_valid),
      .out_data  (out_data),
      .out_sb    (out_sb)
  );

endmodule
