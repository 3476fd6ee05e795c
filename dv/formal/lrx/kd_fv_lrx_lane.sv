// Lane unit for the deskew proof: every output is left undriven, so the proof takes it as free
// and the harness constrains what the deskew buffers and the reorder stage see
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
  output wire [1:0] state;
  output wire [KD_LANE_ID_W-1:0] lane_id;
  output wire [LRX_POS_W-1:0] offset;
  output wire [KD_DESKEW_ADDR_W-1:0] offset_addr;
  output wire req_relock;
  output wire req_confirm;
  output wire hunt_event;
  output wire hit_event;
  output wire miss_event;
  output wire lock_old;
  output wire [LRX_FRAME_W-1:0] last_fas;
  // latest candidate
  output wire [LRX_OFFSET_W-1:0] cand_bitoff;
  output wire [KD_LLM_W-1:0] cand_llm;
  output wire [LRX_POS_W-1:0] cand_wpos;
  // aligned word in stage 1 and its feed mark
  output wire [KD_LANE_W-1:0] aligned_s1;
  output wire feed_s1;

endmodule
