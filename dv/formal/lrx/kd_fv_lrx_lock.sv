// Lock arbiter for the deskew proof: every output is left undriven, so the proof takes it as free
// and the harness constrains what the deskew buffers and the reorder stage see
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
  output wire [LANES-1:0] commit;
  output wire commit_relock;
  output wire [LRX_OFFSET_W-1:0] commit_bitoff;
  output wire [LRX_POS_W-1:0] commit_offset;
  output wire [KD_LANE_ID_W-1:0] commit_lane_id;
  output wire [LRX_POS_W-1:0] commit_fas_pos;
  output wire [KD_LLM_W-1:0] commit_llm;
  output wire [LRX_FRAME_W-1:0] commit_last_fas;
  output wire [LANES-1:0] demote;
  output wire [LANES-1:0] take_cand;
  output wire [LANES-1:0] take_confirm;
  output wire group_loss;
  output wire cut;
  output wire last_hit;
  output wire old_back;
  // group alignment
  output wire aligned;
  output wire [LRX_POS_W-1:0] read_offset;
  output wire ev_skew_err;
  output wire ev_lane_slip;

endmodule
