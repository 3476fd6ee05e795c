// Deskew and reorder properties as concurrent assertions, checked against a copy of every lane word
// written while the group is aligned

// disable iff reads the reset as a plain signal, which lint takes for a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */
module kd_fv_lrx_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         valid_s1,
    input logic [ 16:0] wpos_s1,
    input logic [  6:0] waddr_s1,
    input logic [ 19:0] lane_lock,
    input logic [ 39:0] lane_state,
    input logic [ 99:0] lane_id,
    input logic [339:0] lane_offset,
    input logic [139:0] lane_offset_addr,
    input logic [319:0] aligned_s1,
    input logic [ 19:0] feed_s1,
    input logic         aligned,
    input logic [ 16:0] read_offset,
    input logic [  6:0] read_offset_addr,
    input logic         valid_s2,
    input logic [ 16:0] rpos_s2,
    input logic [  6:0] raddr_s2,
    input logic [ 16:0] rpos_s3,
    input logic [ 99:0] slot_s3,
    input logic         valid_s4,
    input logic [ 16:0] rpos_s4,
    input logic [399:0] select_s4,
    input logic [319:0] lanes_s4,
    input logic [ 19:0] feed_s4,
    input logic         valid_s5,
    input logic         aligned_s5,
    input logic [ 16:0] rpos_s5,
    input logic [319:0] slots_s5,
    input logic         out_valid,
    input logic [319:0] out_data,
    input logic [ 69:0] out_sb
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_lrx.vh"

  localparam LANES = KD_LANES;
  localparam DIST_MIN = LRX_READ_MARGIN;
  localparam DIST_MAX = LRX_READ_MARGIN + KD_SKEW_MAX;

  // Words read within one buffer length of the start of a stretch can carry a feed mark written
  // before it, so placement is checked only after that.
  localparam FED_WORDS = KD_DESKEW_DEPTH + 2;

  function automatic int line_words(input logic [16:0] pos);
    line_words = int'(pos[16:9]) * KD_LANE_FRAME_WORDS + int'(pos[8:0]);
  endfunction

  // The lock's promises, as in the proof. A stretch also needs every lock firm, because a lane
  // that has missed its FAS may be cut, and what it writes then is not a line word.
  function automatic bit promises_kept();
    promises_kept = aligned && (&lane_lock);
    for (int lane = 0; lane < LANES; lane++) begin
      int ahead;
      if (lane_state[2*lane+:2] != LRX_FIRM) promises_kept = 1'b0;
      ahead = line_words(lane_offset[17*lane+:17]) - line_words(read_offset);
      if (ahead < 0) ahead += KD_LLM_MOD * KD_LANE_FRAME_WORDS;
      if (lane_id[5*lane+:5] >= LANES || ahead < DIST_MIN || ahead > DIST_MAX ||
          lane_offset_addr[7*lane+:7] != 7'(line_words(
              lane_offset[17*lane+:17]
          ))) begin
        promises_kept = 1'b0;
      end
      for (int other = lane + 1; other < LANES; other++) begin
        if (lane_id[5*lane+:5] == lane_id[5*other+:5]) promises_kept = 1'b0;
      end
    end
  endfunction

  // steady stretches, each with its own number
  logic steady_q = 1'b0;
  logic [99:0] ids_q;
  logic [339:0] offsets_q;
  logic [16:0] read_offset_q;
  int stretch = 0;
  int stretch_words = 0;
  logic [15:0] written[LANES][int];
  int written_in[LANES][int];
  int read_in[int];
  logic written_feed[LANES][int];
  int read_any[int];
  int read_at[int];
  int stretch_reads = 0;
  int read_s3 = -1;
  int read_s4 = -1;
  bit read_twice;
  bit overwrite_unread;
  int words_checked = 0;

  wire steady_now = rst_n && promises_kept();
  wire steady = steady_now && steady_q && lane_id == ids_q && lane_offset == offsets_q &&
      read_offset == read_offset_q;

  always @(posedge clk) begin
    if (steady_now && !steady) begin
      stretch++;
    end
    steady_q      <= steady_now;
    ids_q         <= lane_id;
    offsets_q     <= lane_offset;
    read_offset_q <= read_offset;
    if (!steady) begin
      stretch_words = 0;
    end else if (valid_s1) begin
      stretch_words++;
    end

    if (steady && valid_s1) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int pos;
        pos                     = line_words(lrx_pos_add(wpos_s1, lane_offset[17*lane+:17]));
        written[lane][pos]      = aligned_s1[16*lane+:16];
        written_feed[lane][pos] = feed_s1[lane];
        written_in[lane][pos]   = stretch;
      end
    end
    if (steady && valid_s2 && stretch_words > FED_WORDS) begin
      read_in[line_words(rpos_s2)] = stretch;
    end
    if (!steady) begin
      stretch_reads = 0;
    end else if (valid_s2) begin
      read_any[line_words(rpos_s2)] = stretch;
      read_at[line_words(rpos_s2)]  = stretch_reads;
      stretch_reads++;
    end
    read_s4 <= read_s3;
    read_s3 <= (steady && valid_s2) ? stretch : -1;
  end

  // the lane word read now was written in this stretch, on every lane
  function automatic bit read_was_written();
    int pos;
    pos = line_words(rpos_s2);
    read_was_written = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!written_in[lane].exists(pos) || written_in[lane][pos] != stretch) begin
        read_was_written = 1'b0;
      end
    end
  endfunction

  // the read now is the first of its line position in this stretch, short of a full wrap
  always_comb begin
    int pos;
    pos = line_words(rpos_s2);
    read_twice = read_any.exists(pos) && read_any[pos] == stretch &&
        stretch_reads - read_at[pos] < KD_LLM_MOD * KD_LANE_FRAME_WORDS;
  end

  // the position whose buffer entry a lane now overwrites was read, if it was written in the stretch
  always_comb begin
    overwrite_unread = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int pos;
      pos = line_words(lrx_pos_add(wpos_s1, lane_offset[17*lane+:17])) - KD_DESKEW_DEPTH;
      if (pos < 0) pos += KD_LLM_MOD * KD_LANE_FRAME_WORDS;
      if (written_in[lane].exists(
              pos
          ) && written_in[lane][pos] == stretch && !(read_any.exists(
              pos
          ) && read_any[pos] == stretch)) begin
        overwrite_unread = 1'b1;
      end
    end
  end

  // every lane word leaving the deskew buffers that was written and read in this stretch is the
  // word and feed mark written
  function automatic bit deskew_read_kept();
    int pos;
    pos = line_words(rpos_s4);
    deskew_read_kept = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (written_in[lane].exists(
              pos
          ) && written_in[lane][pos] == stretch && (lanes_s4[16*lane+:16] != written[lane][pos] ||
                                                    feed_s4[lane] != written_feed[lane][pos])) begin
        deskew_read_kept = 1'b0;
      end
    end
  endfunction

  // every lane word in the frame word leaving, that was written and read in this stretch, is in
  // its own place
  logic [7:0] out_frame;
  logic [8:0] out_word;
  logic       placed;
  logic       aligned_out;
  int         placed_words;

  always_comb begin
    out_frame    = out_sb[KD_SB_FNUM_LSB+:KD_SB_FNUM_W];
    out_word     = out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
    placed       = 1'b1;
    aligned_out  = 1'b1;
    placed_words = 0;
    for (int pair = 0; pair < KD_WORD_BYTES / 2; pair++) begin
      int group_byte;
      int slot;
      int word;
      int logical;
      int pos;
      group_byte = KD_WORD_BYTES * (out_word % 8) + 2 * pair;
      slot = group_byte / KD_INC_BYTES;
      word = 8 * (out_word / 8) + (group_byte % KD_INC_BYTES) / 2;
      logical = (slot + out_frame % LANES) % LANES;
      pos = int'(out_frame) * KD_LANE_FRAME_WORDS + word;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_id[5*lane+:5] == logical && read_in.exists(
                pos
            ) && read_in[pos] == stretch && written_in[lane].exists(
                pos
            ) && written_in[lane][pos] == stretch) begin
          logic [15:0] expected;
          expected = written[lane][pos];
          if (out_word == 0 && 2 * pair == KD_FAS_LLM_BYTE - 1) expected[7:0] = KD_OA2;
          placed_words++;
          aligned_out = aligned_out && out_sb[KD_SB_LALIGN];
          if (out_data[KD_WORD_W-1-16*pair-:16] != expected) placed = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && steady && out_valid) begin
      words_checked += placed_words;
    end
  end

  // a run that never held a stretch long enough checked nothing, which must not pass
  final begin
    $display("kd_fv_lrx_sva: %0d lane words checked in place", words_checked);
    if (words_checked == 0) begin
      $error("no lane word was checked");
    end
  end

  // The pointer checks need only a fixed read offset and, for a lane, its own promises.
  function automatic bit in_range(input logic [16:0] pos);
    in_range = pos[16:9] < KD_LLM_MOD && pos[8:0] < KD_LANE_FRAME_WORDS;
  endfunction

  function automatic logic [4:0] slot_of(input logic [4:0] logical, input logic [16:0] pos);
    logic [4:0] rotation;
    rotation = lrx_mod20(pos[16:9]);
    slot_of  = (logical >= rotation) ? logical - rotation : logical + 5'(LANES) - rotation;
  endfunction

  function automatic bit lane_fits(int lane);
    lane_fits = in_range(lane_offset[17*lane+:17]) &&
        lane_offset_addr[7*lane+:7] == 7'(line_words(lane_offset[17*lane+:17]));
  endfunction

  logic read_fixed_q = 1'b0;
  int read_age = 0;
  int steady_age = 0;
  logic [16:0] rpos_past[3];
  logic [2:0] valid_past;
  logic [319:0] lanes_past;
  logic fed_past;
  wire read_fixed_now = rst_n && in_range(read_offset);
  wire read_fixed = read_fixed_now && read_fixed_q && read_offset == read_offset_q;

  always @(posedge clk) begin
    read_fixed_q <= read_fixed_now;
    read_age     <= read_fixed ? (read_age < 3 ? read_age + 1 : 3) : 0;
    steady_age   <= steady ? (steady_age < 4 ? steady_age + 1 : 4) : 0;
    rpos_past[0] <= rpos_s2;
    rpos_past[1] <= rpos_past[0];
    rpos_past[2] <= rpos_past[1];
    valid_past   <= {valid_past[1:0], valid_s2};
    lanes_past   <= lanes_s4;
    fed_past     <= &feed_s4;
  end

  function automatic bit lanes_write_in_place();
    lanes_write_in_place = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_fits(
              lane
          ) && 7'(waddr_s1 + lane_offset_addr[7*lane+:7]) != 7'(line_words(
              lrx_pos_add(wpos_s1, lane_offset[17*lane+:17])
          ))) begin
        lanes_write_in_place = 1'b0;
      end
    end
  endfunction

  function automatic bit lanes_keep_distance();
    lanes_keep_distance = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [16:0] ahead;
      ahead = lrx_pos_sub(lane_offset[17*lane+:17], read_offset);
      if (lane_fits(
              lane
          ) && ahead[16:9] == 0 &&
              7'(lane_offset_addr[7*lane+:7] - read_offset_addr) != ahead[6:0]) begin
        lanes_keep_distance = 1'b0;
      end
    end
  endfunction

  function automatic bit slots_mapped();
    slots_mapped = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (slot_s3[5*lane+:5] != slot_of(lane_id[5*lane+:5], rpos_s3)) slots_mapped = 1'b0;
    end
  endfunction

  function automatic bit lanes_selected();
    lanes_selected = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < LANES; slot++) begin
        if (select_s4[LANES*slot+lane] != (slot_of(lane_id[5*lane+:5], rpos_s4) == slot)) begin
          lanes_selected = 1'b0;
        end
      end
    end
  endfunction

  function automatic bit slots_single();
    slots_single = 1'b1;
    for (int slot = 0; slot < LANES; slot++) begin
      if ($countones(select_s4[LANES*slot+:LANES]) != 1) slots_single = 1'b0;
    end
  endfunction

  function automatic bit slots_unique();
    slots_unique = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = lane + 1; other < LANES; other++) begin
        if (slot_of(lane_id[5*lane+:5], rpos_s4) == slot_of(lane_id[5*other+:5], rpos_s4)) begin
          slots_unique = 1'b0;
        end
      end
    end
  endfunction

  function automatic bit words_in_slots();
    words_in_slots = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (slots_s5[16*slot_of(lane_id[5*lane+:5], rpos_s5)+:16] != lanes_past[16*lane+:16]) begin
        words_in_slots = 1'b0;
      end
    end
  endfunction

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && valid_s2 && stretch_words > DIST_MAX + 1 |-> read_was_written());

  a_write_pos :
  assert property (@(posedge clk) disable iff (!rst_n) in_range(
      wpos_s1
  ) && waddr_s1 == 7'(line_words(
      wpos_s1
  )));

  a_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n) read_fixed |-> in_range(
      rpos_s2
  ) && raddr_s2 == 7'(line_words(
      rpos_s2
  )));

  a_read_step :
  assert property (@(posedge clk) disable iff (!rst_n) read_fixed && read_age >= 1 |->
      rpos_s2 == (valid_s2 ? lrx_pos_inc(
      rpos_past[0]
  ) : rpos_past[0]));

  a_read_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fixed && read_age >= 3 |-> rpos_s5 == rpos_past[2] && valid_s5 == valid_past[2]);

  a_lane_addr :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_write_in_place());

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) read_fixed |-> lanes_keep_distance());

  a_slot_map :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> slots_mapped());

  a_lane_select :
  assert property (@(posedge clk) disable iff (!rst_n) steady && steady_age >= 1 |-> lanes_selected());

  a_slot_unique :
  assert property (@(posedge clk) disable iff (!rst_n) steady |-> slots_unique());

  a_slot_select :
  assert property (@(posedge clk) disable iff (!rst_n) steady && steady_age >= 1 |-> slots_single());

  a_word_slot :
  assert property (@(posedge clk) disable iff (!rst_n) steady && steady_age >= 2 |-> words_in_slots());

  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && steady_age >= 4 && fed_past |-> aligned_s5);

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) steady && valid_s2 |-> !read_twice);

  a_read_before_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) steady && valid_s1 |-> !overwrite_unread);

  a_word_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      steady && valid_s4 && read_s4 == stretch |-> deskew_read_kept());

  a_word_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) steady && out_valid |-> aligned_out);

  a_word_placed :
  assert property (@(posedge clk) disable iff (!rst_n) steady && out_valid |-> placed);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind kd_lrx kd_fv_lrx_sva u_fv_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid_s1        (valid_s1),
    .wpos_s1         (wpos_s1),
    .waddr_s1        (waddr_s1),
    .lane_lock       (lane_lock),
    .lane_state      (lane_state),
    .lane_id         (lane_id),
    .lane_offset     (lane_offset),
    .lane_offset_addr(lane_offset_addr),
    .aligned_s1      (aligned_s1),
    .feed_s1         (feed_s1),
    .aligned         (aligned),
    .read_offset     (read_offset),
    .read_offset_addr(read_offset_addr),
    .valid_s2        (valid_s2),
    .rpos_s2         (rpos_s2),
    .raddr_s2        (raddr_s2),
    .rpos_s3         (rpos_s3),
    .slot_s3         (slot_s3),
    .valid_s4        (valid_s4),
    .rpos_s4         (rpos_s4),
    .select_s4       (select_s4),
    .lanes_s4        (lanes_s4),
    .feed_s4         (feed_s4),
    .valid_s5        (u_reorder.valid_s5),
    .aligned_s5      (u_reorder.aligned_s5),
    .rpos_s5         (u_reorder.rpos_s5),
    .slots_s5        (u_reorder.slots_s5),
    .out_valid       (out_valid),
    .out_data        (out_data),
    .out_sb          (out_sb)
);
