// One physical lane of the receiver: bit aligner, FAS hunter and lock.
// The hunter looks for an exact FAS at all 16 bit offsets on every word and
// keeps the latest one as a candidate, while the lock flywheel checks the
// expected FAS every 20 frames with a tolerance of four bit errors. The
// arbiter in kd_lrx_lock decides which candidates become locks.
module kd_lrx_lane (
    clk,
    rst_n,
    in_valid,
    in_word,
    valid_s1,
    wpos_s1,
    commit,
    commit_relock,
    commit_bitoff,
    commit_offset,
    commit_lane_id,
    commit_fas_pos,
    commit_llm,
    commit_last_fas,
    demote,
    take_cand,
    take_confirm,
    group_loss,
    cut,
    last_hit,
    old_back,
    state,
    lane_id,
    offset,
    offset_addr,
    req_relock,
    req_confirm,
    hunt_event,
    hit_event,
    miss_event,
    lock_old,
    last_fas,
    cand_bitoff,
    cand_llm,
    cand_wpos,
    aligned_s1,
    feed_s1
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_lrx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // raw lane words and the position of the word now in stage 1
  input wire in_valid;
  input wire [KD_LANE_W-1:0] in_word;
  input wire valid_s1;
  input wire [LRX_POS_W-1:0] wpos_s1;
  // lock commands
  input wire commit;
  input wire commit_relock;
  input wire [LRX_OFFSET_W-1:0] commit_bitoff;
  input wire [LRX_POS_W-1:0] commit_offset;
  input wire [KD_LANE_ID_W-1:0] commit_lane_id;
  input wire [LRX_POS_W-1:0] commit_fas_pos;
  input wire [KD_LLM_W-1:0] commit_llm;
  input wire [LRX_FRAME_W-1:0] commit_last_fas;
  input wire demote;
  input wire take_cand;
  input wire take_confirm;
  input wire group_loss;
  input wire cut;
  input wire last_hit;
  input wire old_back;
  // lock state
  output reg [1:0] state;
  output reg [KD_LANE_ID_W-1:0] lane_id;
  output reg [LRX_POS_W-1:0] offset;
  output reg [KD_DESKEW_ADDR_W-1:0] offset_addr;
  output wire req_relock;
  output wire req_confirm;
  output wire hunt_event;
  output wire hit_event;
  output wire miss_event;
  output reg lock_old;
  output reg [LRX_FRAME_W-1:0] last_fas;
  // latest candidate
  output reg [LRX_OFFSET_W-1:0] cand_bitoff;
  output reg [KD_LLM_W-1:0] cand_llm;
  output reg [LRX_POS_W-1:0] cand_wpos;
  // aligned word in stage 1 and whether it may leave aligned
  output reg [KD_LANE_W-1:0] aligned_s1;
  output wire feed_s1;

  localparam HIST_W = 4 * KD_LANE_W;
  localparam WIN_W = 3 * KD_LANE_W - 4;
  localparam COUNT_W = 6;

  reg  [   KD_LANE_W-1:0] hist1_q;
  reg  [   KD_LANE_W-1:0] hist2_q;
  reg  [   KD_LANE_W-1:0] hist3_q;
  wire [      HIST_W-1:0] stream = {hist3_q, hist2_q, hist1_q, in_word};

  reg  [LRX_OFFSET_W-1:0] bitoff;
  reg  [   LRX_POS_W-1:0] fas_pos;
  reg  [    KD_LLM_W-1:0] exp_llm;
  reg  [             1:0] misses;
  reg                     cand_new;
  reg                     confirm_pending;
  reg  [ LRX_GRACE_W-1:0] prov_words;
  reg                     relocked_in_run;

  // A lane that relocked after the first miss of a cut holds a lock newer
  // than the cut.
  wire                    cut_old = cut && !relocked_in_run;

  // raw word history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist1_q <= {KD_LANE_W{1'b0}};
      hist2_q <= {KD_LANE_W{1'b0}};
      hist3_q <= {KD_LANE_W{1'b0}};
    end else if (in_valid) begin
      hist1_q <= in_word;
      hist2_q <= hist1_q;
      hist3_q <= hist2_q;
    end
  end

  // exact FAS at every offset
  reg     [     15:0] match_now;
  reg     [WIN_W-1:0] window;
  integer             off_idx;

  always @* begin
    for (off_idx = 0; off_idx < 16; off_idx = off_idx + 1) begin
      window = stream[HIST_W-1-off_idx-:WIN_W];
      match_now[off_idx] = (window[WIN_W-1:4] == LRX_FAS_FIXED) && (window[3:0] != 4'hF);
    end
  end

  // aligned word and matches, stage 1
  reg [15:0] match_s1;
  reg [22:0] llm_bits_s1;
  reg [KD_LANE_W-1:0] aligned_h1;
  reg [KD_LANE_W-1:0] aligned_h2;
  wire [2*KD_LANE_W-1:0] pair_now = {hist1_q, in_word};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_s1 <= 16'd0;
    end else if (in_valid) begin
      match_s1 <= match_now;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      aligned_s1  <= pair_now[2*KD_LANE_W-1-bitoff-:KD_LANE_W];
      llm_bits_s1 <= stream[23:1];
      aligned_h1  <= aligned_s1;
      aligned_h2  <= aligned_h1;
    end
  end

  // offset of the first match
  reg     [LRX_OFFSET_W-1:0] det_bitoff;
  integer                    pick;

  always @* begin
    det_bitoff = {LRX_OFFSET_W{1'b0}};
    for (pick = 15; pick >= 0; pick = pick - 1) begin
      if (match_s1[pick]) begin
        det_bitoff = pick[LRX_OFFSET_W-1:0];
      end
    end
  end

  wire                  locked = (state != LRX_HUNT);
  wire                  check_s1 = valid_s1 && locked && (wpos_s1 == fas_pos);
  wire                  det_s1 = valid_s1 && (match_s1 != 16'd0);
  wire                  expected_s1 = check_s1 && (det_bitoff == bitoff);

  // tolerant check of the expected FAS
  reg                   check_s2;
  reg                   check_s3;
  reg     [       39:0] fas_diff_s2;
  reg                   llm_ok_s2;
  reg                   llm_ok_s3;
  reg     [COUNT_W-1:0] errors_s3;
  reg     [COUNT_W-1:0] error_sum;
  integer               bit_idx;

  always @* begin
    error_sum = {COUNT_W{1'b0}};
    for (bit_idx = 0; bit_idx < 40; bit_idx = bit_idx + 1) begin
      error_sum = error_sum + {{(COUNT_W - 1) {1'b0}}, fas_diff_s2[bit_idx]};
    end
  end

  always @(posedge clk) begin
    fas_diff_s2 <= {aligned_h2, aligned_h1, aligned_s1[KD_LANE_W-1:8]} ^ LRX_FAS_FIXED;
    llm_ok_s2   <= (aligned_s1[7:0] == exp_llm);
    errors_s3   <= error_sum;
    llm_ok_s3   <= llm_ok_s2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s2 <= 1'b0;
      check_s3 <= 1'b0;
    end else if (commit && commit_relock) begin
      check_s2 <= 1'b0;
      check_s3 <= 1'b0;
    end else begin
      check_s2 <= check_s1;
      check_s3 <= check_s2;
    end
  end

  wire fas_hit = check_s3 && llm_ok_s3 && (errors_s3 <= LRX_FAS_TOLERANCE);
  wire fas_miss = check_s3 && !fas_hit;

  // next check position and LLM
  wire [LRX_POS_W-1:0] fas_pos_next = lrx_pos_add(fas_pos, {8'd20, 9'd0});
  wire [KD_LLM_W-1:0] exp_llm_next = (exp_llm >= KD_LLM_MOD - LRX_LANE_STEP) ?
      exp_llm - (KD_LLM_MOD - LRX_LANE_STEP) : exp_llm + LRX_LANE_STEP;

  // candidate and its LLM, stage 2
  reg det_s2;
  reg [LRX_OFFSET_W-1:0] det_bitoff_s2;
  reg [22:0] llm_bits_s2;
  reg [LRX_POS_W-1:0] det_wpos_s2;
  wire [KD_LLM_W-1:0] det_llm_s2 = llm_bits_s2[22-det_bitoff_s2-:KD_LLM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_s2 <= 1'b0;
    end else begin
      det_s2 <= det_s1 && !expected_s1;
    end
  end

  always @(posedge clk) begin
    det_bitoff_s2 <= det_bitoff;
    llm_bits_s2   <= llm_bits_s1;
    det_wpos_s2   <= wpos_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_new    <= 1'b0;
      cand_bitoff <= {LRX_OFFSET_W{1'b0}};
      cand_llm    <= {KD_LLM_W{1'b0}};
      cand_wpos   <= {LRX_POS_W{1'b0}};
    end else if (det_s2) begin
      cand_new    <= 1'b1;
      cand_bitoff <= det_bitoff_s2;
      cand_llm    <= det_llm_s2;
      cand_wpos   <= det_wpos_s2;
    end else if (take_cand || fas_hit || cut) begin
      cand_new <= 1'b0;
    end
  end

  // lock state
  reg [1:0] state_next;
  reg [1:0] misses_next;
  reg       confirm_next;

  always @* begin
    state_next   = state;
    misses_next  = misses;
    confirm_next = confirm_pending && !take_confirm;
    if (group_loss) begin
      if (state == LRX_FIRM) begin
        state_next = LRX_PROV;
      end
      confirm_next = locked && (misses == 2'd0) && !lock_old && !cut_old;
    end else if ((demote || cut_old) && (state == LRX_FIRM)) begin
      state_next = LRX_PROV;
    end
    if (cut_old) begin
      confirm_next = 1'b0;
    end
    if (fas_hit) begin
      misses_next = 2'd0;
      if (state_next == LRX_PROV) begin
        confirm_next = 1'b1;
      end
    end else if (fas_miss) begin
      confirm_next = 1'b0;
      if (misses == LRX_MISS_LIMIT - 1) begin
        state_next  = LRX_HUNT;
        misses_next = 2'd0;
      end else begin
        misses_next = misses + 2'd1;
        if (state_next == LRX_FIRM) begin
          state_next = LRX_PROV;
        end
      end
    end
    if (commit) begin
      state_next   = LRX_FIRM;
      confirm_next = 1'b0;
      if (commit_relock) begin
        misses_next = 2'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= LRX_HUNT;
      misses          <= 2'd0;
      confirm_pending <= 1'b0;
      bitoff          <= {LRX_OFFSET_W{1'b0}};
      lane_id         <= {KD_LANE_ID_W{1'b0}};
      offset          <= {LRX_POS_W{1'b0}};
      offset_addr     <= {KD_DESKEW_ADDR_W{1'b0}};
      fas_pos         <= {LRX_POS_W{1'b0}};
      exp_llm         <= {KD_LLM_W{1'b0}};
      last_fas        <= {LRX_FRAME_W{1'b0}};
    end else begin
      state           <= state_next;
      misses          <= misses_next;
      confirm_pending <= confirm_next;
      if (commit && commit_relock) begin
        bitoff <= commit_bitoff;
        lane_id <= commit_lane_id;
        offset <= commit_offset;
        offset_addr <= commit_offset[KD_DESKEW_ADDR_W-1:0] +
            {commit_offset[LRX_WORD_W+2:LRX_WORD_W], 4'd0} +
            {commit_offset[LRX_WORD_W+3:LRX_WORD_W], 3'd0};
        fas_pos <= commit_fas_pos;
        exp_llm <= commit_llm;
        last_fas <= commit_last_fas;
      end else if (check_s3) begin
        if (fas_hit) begin
          last_fas <= fas_pos[LRX_POS_W-1:LRX_WORD_W];
        end
        fas_pos <= fas_pos_next;
        exp_llm <= exp_llm_next;
      end
    end
  end

  // A cut makes every lock older than it, and only a FAS seen after the cut
  // lets the lane rejoin an alignment.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_old <= 1'b0;
    end else if (fas_hit || (commit && commit_relock)) begin
      lock_old <= 1'b0;
    end else if (cut_old) begin
      lock_old <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relocked_in_run <= 1'b0;
    end else if (commit && commit_relock) begin
      relocked_in_run <= !last_hit;
    end else if (last_hit) begin
      relocked_in_run <= 1'b0;
    end
  end

  // A provisional lane feeds the group for its grace, and after that only
  // while the line looks alive: for a lock older than the last cut once an
  // old lock has found its FAS in place again, for any other lock while the
  // last counted FAS check was a hit. This keeps a cut out of the output and
  // still lets the flywheel carry lanes that come back in place.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prov_words <= {LRX_GRACE_W{1'b0}};
    end else if (state != LRX_PROV) begin
      prov_words <= {LRX_GRACE_W{1'b0}};
    end else if (valid_s1 && (prov_words != LRX_PROV_GRACE)) begin
      prov_words <= prov_words + 1'b1;
    end
  end

  assign feed_s1 = (state == LRX_FIRM) ||
      ((state == LRX_PROV) && ((prov_words != LRX_PROV_GRACE) || (lock_old ? old_back : last_hit)));

  assign req_relock = cand_new && (state != LRX_FIRM);
  assign req_confirm = confirm_pending && (state == LRX_PROV);
  assign hunt_event = fas_miss && (misses == LRX_MISS_LIMIT - 1) && !commit;
  assign hit_event = fas_hit;
  assign miss_event = fas_miss;

endmodule
