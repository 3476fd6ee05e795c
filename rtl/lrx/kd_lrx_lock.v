// Lock arbiter for the 20 lanes. It visits the lanes in turn and takes one
// request at a time, a fresh FAS candidate or the confirmation of a
// provisional lock, checks it against the logical lanes claimed by firm
// locks and the skew window, and commits it. When all lanes are firm it
// finds the most delayed one and sets the common read offset behind it.
// Two lane FAS misses with no hit between them are taken as a cut, which
// turns every lock older than the cut provisional. A second slip on one
// lane with no idle line cycle since its first, or a lost write in a deskew
// buffer, realigns the group and counts as a skew error.
module kd_lrx_lock (
    clk,
    rst_n,
    valid_s1,
    frame_s1,
    lane_state,
    lane_id,
    lane_offset,
    lane_req_relock,
    lane_req_confirm,
    lane_hunt_event,
    lane_hit_event,
    lane_miss_event,
    lane_lock_old,
    lane_last_fas,
    lane_overflow,
    cand_bitoff,
    cand_llm,
    cand_wpos,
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
    aligned,
    read_offset,
    ev_skew_err,
    ev_lane_slip
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_lrx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = KD_LANES;

  input wire clk;
  input wire rst_n;
  input wire valid_s1;
  input wire [LRX_FRAME_W-1:0] frame_s1;
  // lane state, lane l at [l*W +: W]
  input wire [2*LANES-1:0] lane_state;
  input wire [KD_LANE_ID_W*LANES-1:0] lane_id;
  input wire [LRX_POS_W*LANES-1:0] lane_offset;
  input wire [LANES-1:0] lane_req_relock;
  input wire [LANES-1:0] lane_req_confirm;
  input wire [LANES-1:0] lane_hunt_event;
  input wire [LANES-1:0] lane_hit_event;
  input wire [LANES-1:0] lane_miss_event;
  input wire [LANES-1:0] lane_lock_old;
  input wire [LRX_FRAME_W*LANES-1:0] lane_last_fas;
  input wire [LANES-1:0] lane_overflow;
  input wire [LRX_OFFSET_W*LANES-1:0] cand_bitoff;
  input wire [KD_LLM_W*LANES-1:0] cand_llm;
  input wire [LRX_POS_W*LANES-1:0] cand_wpos;
  // lock commands to the lanes
  output reg [LANES-1:0] commit;
  output reg commit_relock;
  output reg [LRX_OFFSET_W-1:0] commit_bitoff;
  output reg [LRX_POS_W-1:0] commit_offset;
  output reg [KD_LANE_ID_W-1:0] commit_lane_id;
  output reg [LRX_POS_W-1:0] commit_fas_pos;
  output reg [KD_LLM_W-1:0] commit_llm;
  output reg [LRX_FRAME_W-1:0] commit_last_fas;
  output reg [LANES-1:0] demote;
  output reg [LANES-1:0] take_cand;
  output reg [LANES-1:0] take_confirm;
  output reg group_loss;
  output reg cut;
  output wire last_hit;
  output reg old_back;
  // group alignment
  output reg aligned;
  output reg [LRX_POS_W-1:0] read_offset;
  output reg ev_skew_err;
  output reg ev_lane_slip;

  localparam [2:0] ST_SCAN = 3'd0;
  localparam [2:0] ST_CALC = 3'd1;
  localparam [2:0] ST_DIST = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_COMMIT = 3'd4;
  localparam [2:0] ST_ALIGN = 3'd5;
  localparam [2:0] ST_SET = 3'd6;
  localparam [2:0] ST_SETTLE = 3'd7;

  localparam signed [LRX_DIST_W-1:0] SKEW_LIMIT = KD_SKEW_MAX;
  localparam signed [LRX_DIST_W-1:0] BUFFER_LAST = KD_DESKEW_DEPTH - 1;
  localparam [LRX_POS_W-1:0] FAS_PERIOD = {8'd20, 9'd0};
  localparam [LRX_POS_W-1:0] MARGIN = LRX_READ_MARGIN;
  localparam [LRX_WORD_W-1:0] FAS_LAST_WORD = LRX_FAS_LAST_WORD;

  reg  [               2:0] arb_state;
  reg  [  KD_LANE_ID_W-1:0] arb_ptr;
  reg  [  KD_LANE_ID_W-1:0] arb_lane;
  reg                       arb_relock;
  reg  [               1:0] arb_prev_state;
  reg  [  KD_LANE_ID_W-1:0] arb_prev_id;
  reg  [  LRX_OFFSET_W-1:0] arb_bitoff;
  reg  [      KD_LLM_W-1:0] arb_llm;
  reg  [     LRX_POS_W-1:0] arb_cand_wpos;
  reg  [     LRX_POS_W-1:0] arb_offset;
  reg  [  KD_LANE_ID_W-1:0] arb_id;
  reg                       arb_stale;
  reg  [   LRX_FRAME_W-1:0] arb_age;
  reg  [   LRX_FRAME_W-1:0] arb_lane_age   [0:LANES-1];
  reg  [         LANES-1:0] arb_older;
  reg                       arb_abort;
  reg                       skew_excursion;
  reg  [               1:0] miss_run;
  reg  [      LRX_DIST_W:0] arb_dist       [0:LANES-1];
  reg  [      LRX_DIST_W:0] arb_read_dist;
  reg  [         LANES-1:0] arb_window_bad;
  reg  [         LANES-1:0] arb_claim_bad;
  reg                       arb_buffer_ok;
  reg  [     LRX_POS_W-1:0] align_min;
  reg  [KD_DESKEW_ADDR_W:0] settle_count;
  reg  [         LANES-1:0] slip_mark;

  // lane fields
  wire [         LANES-1:0] lane_firm;
  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_firm
      assign lane_firm[lane_g] = (lane_state[2*lane_g+:2] == LRX_FIRM);
    end
  endgenerate

  // Lane fields padded to 32 entries, so a 5-bit lane index never reads
  // past the end of a bus.
  localparam PAD = 32 - LANES;
  wire [2*32-1:0] state_pad = {{(2 * PAD) {1'b0}}, lane_state};
  wire [LRX_POS_W*32-1:0] offset_pad = {{(LRX_POS_W * PAD) {1'b0}}, lane_offset};
  wire [KD_LANE_ID_W*32-1:0] id_pad = {{(KD_LANE_ID_W * PAD) {1'b0}}, lane_id};
  wire [31:0] relock_pad = {{PAD{1'b0}}, lane_req_relock};
  wire [31:0] confirm_pad = {{PAD{1'b0}}, lane_req_confirm};
  wire [LRX_POS_W*32-1:0] cand_wpos_pad = {{(LRX_POS_W * PAD) {1'b0}}, cand_wpos};
  wire [LRX_OFFSET_W*32-1:0] cand_bitoff_pad = {{(LRX_OFFSET_W * PAD) {1'b0}}, cand_bitoff};
  wire [KD_LLM_W*32-1:0] cand_llm_pad = {{(KD_LLM_W * PAD) {1'b0}}, cand_llm};
  wire [LRX_FRAME_W*32-1:0] last_fas_pad = {{(LRX_FRAME_W * PAD) {1'b0}}, lane_last_fas};
  wire [31:0] slip_mark_pad = {{PAD{1'b0}}, slip_mark};

  wire [1:0] ptr_state = state_pad[2*arb_ptr+:2];
  wire [LRX_POS_W-1:0] ptr_offset = offset_pad[LRX_POS_W*arb_ptr+:LRX_POS_W];
  wire [KD_LANE_ID_W-1:0] ptr_id = id_pad[KD_LANE_ID_W*arb_ptr+:KD_LANE_ID_W];
  wire ptr_request = relock_pad[arb_ptr] || confirm_pad[arb_ptr];
  wire [KD_LANE_ID_W-1:0] ptr_next = (arb_ptr == LANES - 1) ? {KD_LANE_ID_W{1'b0}} : arb_ptr + 1'b1;

  // candidate arithmetic
  wire [LRX_POS_W-1:0] cand_pos = {arb_llm, FAS_LAST_WORD};
  wire [LRX_POS_W-1:0] cand_offset = lrx_pos_sub(cand_pos, arb_cand_wpos);

  // window checks
  reg [LRX_POS_W-1:0] scan_offset;
  wire [LRX_DIST_W:0] align_dist = lrx_pos_dist(scan_offset, align_min);
  reg [LANES-1:0] dist_bad;
  wire signed [LRX_DIST_W-1:0] read_dist = arb_read_dist[LRX_DIST_W-1:0];
  integer lane_idx;

  always @* begin
    for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin
      dist_bad[lane_idx] = arb_dist[lane_idx][LRX_DIST_W] ||
          ($signed(arb_dist[lane_idx][LRX_DIST_W-1:0]) > SKEW_LIMIT) ||
          ($signed(arb_dist[lane_idx][LRX_DIST_W-1:0]) < -SKEW_LIMIT);
    end
  end

  // A lock that is older than the last cut counts no miss, or the lanes that
  // still hold their old places would keep seeing new cuts.
  wire any_hit = (lane_hit_event != {LANES{1'b0}});
  wire any_miss = ((lane_miss_event & ~lane_lock_old) != {LANES{1'b0}});
  wire cut_now = any_miss && !any_hit && (miss_run == 2'd1);

  assign last_hit = (miss_run == 2'd0);

  // A conflicting firm lane gives way only to a fresher FAS. A request that
  // meets a cut on its way through is dropped, because its FAS is older.
  wire [LANES-1:0] others = ~({{(LANES - 1) {1'b0}}, 1'b1} << arb_lane);
  wire [LANES-1:0] conflict = arb_claim_bad | arb_window_bad;
  wire accept = !arb_stale && !arb_abort && !cut_now && ((conflict & ~arb_older) == {LANES{1'b0}});
  wire second_slip = arb_relock && slip_mark_pad[arb_lane];
  wire keep_alignment = arb_buffer_ok && (conflict == {LANES{1'b0}}) &&
      (!arb_relock || (arb_id == arb_prev_id)) && !second_slip;
  wire realign = (arb_state == ST_COMMIT) && accept && aligned && !keep_alignment;

  // A write held back by a read drains in the next free cycle of its bank.
  // After a slip that can take until an idle line cycle, and a second slip
  // before then could lose a write, so it realigns the group instead.
  wire slip_realign = (arb_state == ST_COMMIT) && accept && aligned && second_slip;
  wire overflow_now = (lane_overflow != {LANES{1'b0}});
  wire cand_same = (cand_wpos_pad[LRX_POS_W*arb_lane+:LRX_POS_W] == arb_cand_wpos) &&
      (cand_bitoff_pad[LRX_OFFSET_W*arb_lane+:LRX_OFFSET_W] == arb_bitoff);

  // The loss goes out registered, so it reaches the lanes in the same cycle as
  // the commit that caused it, and the commit wins there.
  wire loss_now = realign || (aligned && ((lane_hunt_event != {LANES{1'b0}}) || overflow_now));

  function [LRX_FRAME_W-1:0] frame_age;
    input [LRX_FRAME_W-1:0] now;
    input [LRX_FRAME_W-1:0] then;
    reg [LRX_FRAME_W:0] diff;
    begin
      diff = {1'b0, now} - {1'b0, then};
      frame_age = diff[LRX_FRAME_W] ? diff[LRX_FRAME_W-1:0] + KD_LLM_MOD[LRX_FRAME_W-1:0] :
          diff[LRX_FRAME_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    scan_offset <= ptr_offset;
  end

  // Slips since the last idle line cycle or loss of alignment. The mark is
  // set the cycle after the commit and the new write address reaches the
  // buffer one cycle later, so an idle cycle that clears it always comes
  // after the last write at the old address.
  wire [LANES-1:0] slip_set = commit & {LANES{commit_relock}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_mark <= {LANES{1'b0}};
    end else if (!valid_s1 || !aligned) begin
      slip_mark <= slip_set;
    end else begin
      slip_mark <= slip_mark | slip_set;
    end
  end

  always @(posedge clk) begin
    if (arb_state == ST_DIST) begin
      for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin
        arb_dist[lane_idx] <= lrx_pos_dist(arb_offset, lane_offset[LRX_POS_W*lane_idx+:LRX_POS_W]);
        arb_lane_age[lane_idx] <= frame_age(
            frame_s1, lane_last_fas[LRX_FRAME_W*lane_idx+:LRX_FRAME_W]
        );
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_state       <= ST_SCAN;
      arb_ptr         <= {KD_LANE_ID_W{1'b0}};
      arb_lane        <= {KD_LANE_ID_W{1'b0}};
      arb_relock      <= 1'b0;
      arb_prev_state  <= LRX_HUNT;
      arb_prev_id     <= {KD_LANE_ID_W{1'b0}};
      arb_bitoff      <= {LRX_OFFSET_W{1'b0}};
      arb_llm         <= {KD_LLM_W{1'b0}};
      arb_cand_wpos   <= {LRX_POS_W{1'b0}};
      arb_offset      <= {LRX_POS_W{1'b0}};
      arb_id          <= {KD_LANE_ID_W{1'b0}};
      arb_stale       <= 1'b0;
      arb_age         <= {LRX_FRAME_W{1'b0}};
      arb_older       <= {LANES{1'b0}};
      arb_abort       <= 1'b0;
      skew_excursion  <= 1'b0;
      miss_run        <= 2'd0;
      demote          <= {LANES{1'b0}};
      commit_last_fas <= {LRX_FRAME_W{1'b0}};
      arb_read_dist   <= {(LRX_DIST_W + 1) {1'b0}};
      arb_window_bad  <= {LANES{1'b0}};
      arb_claim_bad   <= {LANES{1'b0}};
      arb_buffer_ok   <= 1'b0;
      align_min       <= {LRX_POS_W{1'b0}};
      settle_count    <= {(KD_DESKEW_ADDR_W + 1) {1'b0}};
      commit          <= {LANES{1'b0}};
      commit_relock   <= 1'b0;
      commit_bitoff   <= {LRX_OFFSET_W{1'b0}};
      commit_offset   <= {LRX_POS_W{1'b0}};
      commit_lane_id  <= {KD_LANE_ID_W{1'b0}};
      commit_fas_pos  <= {LRX_POS_W{1'b0}};
      commit_llm      <= {KD_LLM_W{1'b0}};
      take_cand       <= {LANES{1'b0}};
      take_confirm    <= {LANES{1'b0}};
      aligned         <= 1'b0;
      read_offset     <= {LRX_POS_W{1'b0}};
      ev_skew_err     <= 1'b0;
      ev_lane_slip    <= 1'b0;
      group_loss      <= 1'b0;
      cut             <= 1'b0;
      old_back        <= 1'b0;
    end else begin
      commit       <= {LANES{1'b0}};
      demote       <= {LANES{1'b0}};
      take_cand    <= {LANES{1'b0}};
      take_confirm <= {LANES{1'b0}};
      ev_skew_err  <= 1'b0;
      ev_lane_slip <= 1'b0;
      group_loss   <= loss_now;
      cut          <= cut_now;
      if (loss_now) begin
        aligned <= 1'b0;
      end

      // misses in a row
      if (any_hit) begin
        miss_run <= 2'd0;
      end else if (any_miss && (miss_run != 2'd2)) begin
        miss_run <= miss_run + 2'd1;
      end
      if (cut_now && (arb_state != ST_SCAN)) begin
        arb_abort <= 1'b1;
      end

      // an old lock found in place shows the line back where it was
      if (cut_now) begin
        old_back <= 1'b0;
      end else if ((lane_hit_event & lane_lock_old) != {LANES{1'b0}}) begin
        old_back <= 1'b1;
      end

      case (arb_state)
        // visit the lanes in turn
        ST_SCAN: begin
          arb_ptr <= ptr_next;
          if (ptr_request) begin
            arb_lane       <= arb_ptr;
            arb_relock     <= relock_pad[arb_ptr];
            arb_prev_state <= ptr_state;
            arb_prev_id    <= ptr_id;
            arb_bitoff     <= cand_bitoff_pad[LRX_OFFSET_W*arb_ptr+:LRX_OFFSET_W];
            arb_llm        <= cand_llm_pad[KD_LLM_W*arb_ptr+:KD_LLM_W];
            arb_cand_wpos  <= cand_wpos_pad[LRX_POS_W*arb_ptr+:LRX_POS_W];
            arb_offset     <= ptr_offset;
            arb_id         <= ptr_id;
            if (!relock_pad[arb_ptr]) begin
              take_confirm[arb_ptr] <= 1'b1;
            end
            arb_abort <= cut_now || cut;
            arb_state <= ST_CALC;
          end else if ((&lane_firm) && !aligned && (arb_ptr == 0)) begin
            align_min <= ptr_offset;
            arb_state <= ST_ALIGN;
          end
        end

        // offset, identity and flywheel of a candidate
        ST_CALC: begin
          if (arb_relock) begin
            arb_offset <= cand_offset;
            arb_id <= lrx_mod20(arb_llm);
            arb_age <= frame_age(frame_s1, arb_cand_wpos[LRX_POS_W-1:LRX_WORD_W]);
            arb_stale <= (frame_age(
                frame_s1, arb_cand_wpos[LRX_POS_W-1:LRX_WORD_W]
            ) > LRX_CAND_MAX_AGE);
            commit_last_fas <= arb_cand_wpos[LRX_POS_W-1:LRX_WORD_W];
            commit_fas_pos <= lrx_pos_add(arb_cand_wpos, FAS_PERIOD);
            commit_llm     <= (arb_llm >= KD_LLM_MOD - LRX_LANE_STEP) ?
                arb_llm - (KD_LLM_MOD - LRX_LANE_STEP) : arb_llm + LRX_LANE_STEP;
          end else begin
            arb_age   <= frame_age(frame_s1, last_fas_pad[LRX_FRAME_W*arb_lane+:LRX_FRAME_W]);
            arb_stale <= 1'b0;
          end
          arb_state <= ST_DIST;
        end

        // distance to every lane and to the read pointer
        ST_DIST: begin
          for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin
            arb_claim_bad[lane_idx] <= lane_firm[lane_idx] && others[lane_idx] &&
                (lane_id[KD_LANE_ID_W*lane_idx+:KD_LANE_ID_W] == arb_id);
          end
          arb_read_dist <= lrx_pos_dist(arb_offset, read_offset);
          arb_state     <= ST_CHECK;
        end

        ST_CHECK: begin
          arb_window_bad <= dist_bad & lane_firm & others;
          for (lane_idx = 0; lane_idx < LANES; lane_idx = lane_idx + 1) begin
            arb_older[lane_idx] <= (arb_lane_age[lane_idx] > arb_age);
          end
          arb_buffer_ok  <= !arb_read_dist[LRX_DIST_W] && (read_dist > 0) && (read_dist <= BUFFER_LAST);
          arb_state <= ST_COMMIT;
        end

        // take the lock, refuse it, or realign the group around it
        ST_COMMIT: begin
          if (accept) begin
            commit[arb_lane] <= 1'b1;
            demote           <= conflict;
            commit_relock    <= arb_relock;
            commit_bitoff    <= arb_bitoff;
            commit_offset    <= arb_offset;
            commit_lane_id   <= arb_id;
            ev_lane_slip     <= arb_relock && (arb_prev_state == LRX_PROV);
          end
          if (arb_relock && (accept || arb_stale) && cand_same) begin
            take_cand[arb_lane] <= 1'b1;
          end

          // A skew conflict is reported once per excursion, also one that
          // the fresher FAS wins, because lanes beyond the limit take turns
          // in the lock. Only a new alignment ends the excursion.
          if (!arb_stale && (arb_window_bad != {LANES{1'b0}}) && !skew_excursion) begin
            ev_skew_err    <= 1'b1;
            skew_excursion <= 1'b1;
          end
          arb_state <= ST_SCAN;
        end

        // most delayed lane, one lane a cycle and one behind the pointer
        ST_ALIGN: begin
          arb_ptr <= ptr_next;
          if (align_dist[LRX_DIST_W-1]) begin
            align_min <= scan_offset;
          end
          if (arb_ptr == 0) begin
            arb_state <= ST_SET;
          end
        end

        ST_SET: begin
          read_offset  <= lrx_pos_sub(align_min, MARGIN);
          settle_count <= {(KD_DESKEW_ADDR_W + 1) {1'b0}};
          arb_state    <= ST_SETTLE;
        end

        // Hold alignment back for one buffer length, because a lane that
        // locked last has not yet written the words the read pointer meets.
        ST_SETTLE: begin
          if (!(&lane_firm) || cut_now || cut) begin
            arb_state <= ST_SCAN;
          end else if (settle_count[KD_DESKEW_ADDR_W]) begin
            aligned        <= 1'b1;
            skew_excursion <= 1'b0;
            arb_state      <= ST_SCAN;
          end else if (valid_s1) begin
            settle_count <= settle_count + 1'b1;
          end
        end

        default: arb_state <= ST_SCAN;
      endcase

      if ((slip_realign || overflow_now) && !skew_excursion) begin
        ev_skew_err    <= 1'b1;
        skew_excursion <= 1'b1;
      end
    end
  end

endmodule
