// Formal harness for the transpose of the reorder stage, with the crossbar set straight through so
// that slot j takes physical lane j
module kd_fv_lrx_transpose (
    input wire         clk,
    input wire         rst_n,
    input wire         valid_s4,
    input wire         aligned_s4,
    input wire [319:0] lanes_s4
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_lrx.vh"

  localparam LANES = KD_LANES;
  localparam GROUP = KD_GROUP_WORDS;

  function automatic in_range(input [LRX_POS_W-1:0] pos);
    in_range = pos[LRX_POS_W-1:LRX_WORD_W] < KD_LLM_MOD && pos[LRX_WORD_W-1:0] < KD_LANE_FRAME_WORDS;
  endfunction

  // reset first, then free
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @* begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // The read position steps with every valid word and holds in between, as in the receiver.
  reg  [LRX_POS_W-1:0] last_pos_q;
  wire [LRX_POS_W-1:0] rpos_s4 = valid_s4 ? lrx_pos_inc(last_pos_q) : last_pos_q;

  always @(posedge clk) begin
    last_pos_q <= rpos_s4;
  end

  always @* begin
    assume (in_range(last_pos_q));
  end

  reg [LANES*LANES-1:0] select_s4;
  integer slot_idx;

  always @* begin
    select_s4 = {(LANES * LANES) {1'b0}};
    for (slot_idx = 0; slot_idx < LANES; slot_idx = slot_idx + 1) begin
      select_s4[LANES*slot_idx+slot_idx] = 1'b1;
    end
  end

  wire                 out_valid;
  wire [KD_WORD_W-1:0] out_data;
  wire [  KD_SB_W-1:0] out_sb;

  kd_lrx_reorder u_reorder (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_s4  (valid_s4),
      .aligned_s4(aligned_s4),
      .rpos_s4   (rpos_s4),
      .select_s4 (select_s4),
      .lanes_s4  (lanes_s4),
      .out_valid (out_valid),
      .out_data  (out_data),
      .out_sb    (out_sb)
  );

  // a stretch of aligned words, and the valid words at stage 5 since it began
  reg        steady_q;
  reg  [4:0] words_q;
  wire       steady = rst_n && started_q && aligned_s4 && steady_q;
  wire       group_inside = words_q == 5'd16;

  always @(posedge clk) begin
    steady_q <= rst_n && started_q && aligned_s4;
    if (!steady) begin
      words_q <= 5'd0;
    end else if (u_reorder.valid_s5 && !group_inside) begin
      words_q <= words_q + 1'b1;
    end
  end

  // the slot and line position followed, left undriven for the proof script to make free constants
  wire [KD_LANE_ID_W-1:0] slot_q;
  wire [   LRX_POS_W-1:0] pos_q;
  wire [ LRX_FRAME_W-1:0] pos_frame = pos_q[LRX_POS_W-1:LRX_WORD_W];
  wire [  LRX_WORD_W-1:0] pos_word = pos_q[LRX_WORD_W-1:0];

  always @* begin
    assume (slot_q < LANES && in_range(pos_q));
  end

  wire                 take_now = steady && valid_s4 && rpos_s4 == pos_q;
  reg                  taken_q;
  reg  [KD_LANE_W-1:0] word_q;

  always @(posedge clk) begin
    if (!steady) begin
      taken_q <= 1'b0;
    end else if (take_now) begin
      taken_q <= 1'b1;
      word_q  <= lanes_s4[KD_LANE_W*slot_q+:KD_LANE_W];
    end
  end

  // lane word k of slot j holds group bytes 16j + 2(k mod 8) and the one after
  wire [8:0] group_byte = 9'd16 * slot_q + 9'd2 * pos_word[2:0];
  wire [2:0] group_word = group_byte / 9'd40;
  wire [5:0] word_byte = group_byte - 9'd40 * group_word;
  wire [LRX_WORD_W-1:0] frame_word = {pos_word[LRX_WORD_W-1:3], group_word};

  wire out_here = out_valid && out_sb[KD_SB_FNUM_LSB+:KD_SB_FNUM_W] == pos_frame &&
      out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W] == frame_word;
  wire [15:0] out_pair = out_data[KD_WORD_W-1-8*word_byte-:16];
  wire [15:0] expected = (frame_word == 0 && word_byte == KD_FAS_LLM_BYTE - 1) ?
      {word_q[15:8], KD_OA2} : word_q;

  always @* begin
    if (steady && taken_q && group_inside && out_here) begin
      a_group_aligned : assert (out_sb[KD_SB_LALIGN]);
      a_slot_placed : assert (out_pair == expected);
    end
  end

  // Helpers for the induction. The position at stage 5 says where the followed word is: in
  // stage 5, in the collect registers, or in the held group.
  wire [LRX_POS_W-1:0] rpos_s5 = u_reorder.rpos_s5;
  wire valid_s5 = u_reorder.valid_s5;
  wire [LRX_POS_W-1:0] group_start = {pos_frame, pos_word[LRX_WORD_W-1:3], 3'd0};
  wire [LRX_POS_W-1:0] rel = lrx_pos_sub(rpos_s5, group_start);
  wire rel_near = rel[LRX_POS_W-1:LRX_WORD_W] == 0 && rel[LRX_WORD_W-1:0] < 16;
  wire [4:0] rel_words = rel[4:0];
  wire [3:0] group_seen = valid_s5 ? {1'b0, rpos_s5[2:0]} : {1'b0, rpos_s5[2:0]} + 1'b1;
  wire [KD_WORD_W*GROUP-1:0] held = u_reorder.group_words;
  wire [KD_LANE_W*LANES-1:0] slots_s5 = u_reorder.slots_s5;
  wire [KD_LANE_W*LANES-1:0] collected = u_reorder.collect[pos_word[2:0]];

  always @* begin
    if (started_q) begin
      h_counts : assert (words_q <= 5'd16);
    end
    if (started_q && rst_n && steady_q) begin
      h_position : assert (rpos_s5 == last_pos_q && in_range(rpos_s5));
    end
    if (steady) begin
      h_aligned : assert (u_reorder.aligned_s5);
      if (group_seen != 0 && words_q >= group_seen) begin
        h_collect_good : assert (u_reorder.collect_good);
      end
      if (words_q >= ((group_seen == 8) ? 5'd8 : 5'd8 + group_seen)) begin
        h_group_good : assert (u_reorder.group_good);
      end
    end
    if (steady && taken_q && rel_near) begin
      if (rpos_s5 == pos_q && valid_s5) begin
        h_in_s5 : assert (slots_s5[KD_LANE_W*slot_q+:KD_LANE_W] == word_q);
      end
      if (pos_word[2:0] != 3'd7 && rel_words < 8 && rel_words >= pos_word[2:0] &&
          !(rpos_s5 == pos_q && valid_s5)) begin
        h_collected : assert (collected[KD_LANE_W*slot_q+:KD_LANE_W] == word_q);
      end
      if ((rel_words == 7 && !valid_s5) || (rel_words >= 8 && rel_words < 15) ||
          (rel_words == 15 && valid_s5)) begin
        h_held : assert (held[KD_WORD_W*GROUP-1-8*group_byte-:16] == word_q);
      end
    end
  end

  always @* begin
    c_slot_out : cover (steady && taken_q && group_inside && out_here);
  end

endmodule
