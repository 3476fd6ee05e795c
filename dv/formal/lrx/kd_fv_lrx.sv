// Formal harness for the read side of the lane receiver, with the lane units and the lock arbiter cut
module kd_fv_lrx #(
    parameter PART = 0
) (
    input wire         clk,
    input wire         rst_n,
    input wire         in_valid,
    input wire [319:0] in_data
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_lrx.vh"

  // PART selects the property set. The whole unit keeps one RAM entry per lane, the other parts
  // cut the deskew buffers.
  localparam WHOLE = 0;
  localparam POINTER = 1;
  localparam SLOT = 2;
  localparam WORD = 3;

  localparam LANES = KD_LANES;
  localparam ADDR_W = KD_DESKEW_ADDR_W;
  localparam [LRX_WORD_W-1:0] DIST_MIN = LRX_READ_MARGIN;
  localparam [LRX_WORD_W-1:0] DIST_MAX = LRX_READ_MARGIN + KD_SKEW_MAX;

  wire                 out_valid;
  wire [KD_WORD_W-1:0] out_data;
  wire [  KD_SB_W-1:0] out_sb;
  wire [    LANES-1:0] lane_lock;
  wire                 lane_align;
  wire                 ev_skew_err;
  wire                 ev_lane_slip;
  wire                 ev_ecc_corr;
  wire                 ev_ecc_uncorr;
  wire [  5*LANES-1:0] ev_prbs_err;

  kd_lrx u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_prbs_en   (1'b0),
      .inj_ecc_single(1'b0),
      .inj_ecc_double(1'b0),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .out_valid     (out_valid),
      .out_data      (out_data),
      .out_sb        (out_sb),
      .lane_lock     (lane_lock),
      .lane_align    (lane_align),
      .ev_skew_err   (ev_skew_err),
      .ev_lane_slip  (ev_lane_slip),
      .ev_ecc_corr   (ev_ecc_corr),
      .ev_ecc_uncorr (ev_ecc_uncorr),
      .ev_prbs_err   (ev_prbs_err)
  );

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

  // Line position to buffer address, counted from frame 0 word 0. We take 408 modulo 128 (24)
  // before the product, which keeps the solver off a full multiplier.
  function automatic [ADDR_W-1:0] line_addr(input [LRX_POS_W-1:0] pos);
    line_addr = pos[ADDR_W+LRX_WORD_W-1:LRX_WORD_W] * 7'd24 + pos[ADDR_W-1:0];
  endfunction

  function automatic in_range(input [LRX_POS_W-1:0] pos);
    in_range = pos[LRX_POS_W-1:LRX_WORD_W] < KD_LLM_MOD && pos[LRX_WORD_W-1:0] < KD_LANE_FRAME_WORDS;
  endfunction

  // logical lane L carries slot (L - frame) mod 20 of each group of 20 increments
  function automatic [KD_LANE_ID_W-1:0] slot_of(input [KD_LANE_ID_W-1:0] logical,
                                                input [LRX_POS_W-1:0] pos);
    reg [KD_LANE_ID_W-1:0] rotation;
    begin
      rotation = lrx_mod20(pos[LRX_POS_W-1:LRX_WORD_W]);
      slot_of  = (logical >= rotation) ? logical - rotation : logical + LANES[KD_LANE_ID_W-1:0] - rotation;
    end
  endfunction

  // What the lock promises while the group is aligned: every lane firm and feeding, on its own
  // logical lane, its buffer address matching its line position, and between the read margin and
  // the skew limit ahead of the read pointer. Where the deskew buffers are cut, every word read
  // also carries its feed mark, which the deskew proof gives.
  wire [KD_LANE_ID_W*LANES-1:0] ids = u_dut.lane_id;
  wire [   LRX_POS_W*LANES-1:0] offsets = u_dut.lane_offset;
  wire [      ADDR_W*LANES-1:0] offset_addrs = u_dut.lane_offset_addr;
  wire [         LRX_POS_W-1:0] read_offset = u_dut.read_offset;
  wire [             LANES-1:0] lane_ok;
  wire                          steady;

  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_promise
      wire [KD_LANE_ID_W-1:0] id = ids[KD_LANE_ID_W*lane_gen+:KD_LANE_ID_W];
      wire [LRX_POS_W-1:0] offset = offsets[LRX_POS_W*lane_gen+:LRX_POS_W];
      wire [LRX_POS_W-1:0] ahead = lrx_pos_sub(offset, read_offset);
      wire [ADDR_W-1:0] offset_addr = offset_addrs[ADDR_W*lane_gen+:ADDR_W];
      reg distinct;
      integer other;

      always @* begin
        distinct = 1'b1;
        for (other = 0; other < LANES; other = other + 1) begin
          if (other != lane_gen && ids[KD_LANE_ID_W*other+:KD_LANE_ID_W] == id) begin
            distinct = 1'b0;
          end
        end
      end

      assign lane_ok[lane_gen] = u_dut.lane_state[2*lane_gen+:2] == LRX_FIRM && id < LANES &&
          distinct && in_range(
          offset
      ) && offset_addr == line_addr(
          offset
      ) && ahead[LRX_POS_W-1:LRX_WORD_W] == 0 && ahead[LRX_WORD_W-1:0] >= DIST_MIN &&
          ahead[LRX_WORD_W-1:0] <= DIST_MAX;
    end
  endgenerate

  wire read_fed = (PART == WHOLE) || (&u_dut.feed_s4);
  wire steady_now = rst_n && started_q && u_dut.aligned && (&lane_lock) && (&lane_ok) &&
      (&u_dut.feed_s1) && read_fed && (u_dut.overflow_s3 == {LANES{1'b0}}) && in_range(
      read_offset
  );

  // A stretch keeps every lane's identity and offset and the read offset unchanged.
  reg steady_q;
  reg [KD_LANE_ID_W*LANES-1:0] ids_q;
  reg [LRX_POS_W*LANES-1:0] offsets_q;
  reg [LRX_POS_W-1:0] read_offset_q;

  wire same = ids == ids_q && offsets == offsets_q && read_offset == read_offset_q;
  assign steady = steady_now && steady_q && same;

  always @(posedge clk) begin
    steady_q      <= steady_now;
    ids_q         <= ids;
    offsets_q     <= offsets;
    read_offset_q <= read_offset;
  end

  // cycles since the stretch began, up to four
  reg  [2:0] age_q;
  wire       old = age_q == 3'd4;

  always @(posedge clk) begin
    if (!steady) begin
      age_q <= 3'd0;
    end else if (!old) begin
      age_q <= age_q + 1'b1;
    end
  end

  always @* begin
    if (started_q) begin
      h_age : assert (age_q <= 3'd4);
    end
  end

  // the lane word followed: physical lane and line position, left undriven for the proof script
  // to make free constants
  wire [KD_LANE_ID_W-1:0] lane_q;
  wire [   LRX_POS_W-1:0] pos_q;
  wire [ LRX_FRAME_W-1:0] pos_frame = pos_q[LRX_POS_W-1:LRX_WORD_W];
  wire [  LRX_WORD_W-1:0] pos_word = pos_q[LRX_WORD_W-1:0];
  wire [KD_LANE_ID_W-1:0] logical = ids[KD_LANE_ID_W*lane_q+:KD_LANE_ID_W];

  always @* begin
    assume (lane_q < LANES && in_range(pos_q));
  end

  generate
    if (PART == POINTER) begin : g_pointer

      // the write position and its buffer address
      always @* begin
        if (started_q && rst_n) begin
          a_write_pos :
          assert (in_range(u_dut.wpos_s1) && u_dut.waddr_s1 == line_addr(u_dut.wpos_s1));
        end
      end

      // The pointers need only a fixed read offset and the followed lane's own promises, so we
      // check them under those alone, which is stronger than under the whole stretch.
      reg read_fixed_q;
      reg [1:0] read_age_q;
      wire read_fixed_now = rst_n && started_q && in_range(read_offset);
      wire read_fixed = read_fixed_now && read_fixed_q && read_offset == read_offset_q;

      always @(posedge clk) begin
        read_fixed_q <= read_fixed_now;
        if (!read_fixed) begin
          read_age_q <= 2'd0;
        end else if (read_age_q != 2'd3) begin
          read_age_q <= read_age_q + 1'b1;
        end
      end

      // The read position steps by one with every valid word and holds in between, so every line
      // position is read once and in order. Stage 5 carries the same position three cycles on.
      reg [LRX_POS_W-1:0] rpos_q[0:2];
      reg [2:0] valid_q;

      always @(posedge clk) begin
        rpos_q[0] <= u_dut.rpos_s2;
        rpos_q[1] <= rpos_q[0];
        rpos_q[2] <= rpos_q[1];
        valid_q   <= {valid_q[1:0], u_dut.valid_s2};
      end

      always @* begin
        if (read_fixed) begin
          a_read_addr :
          assert (in_range(u_dut.rpos_s2) && u_dut.raddr_s2 == line_addr(u_dut.rpos_s2));
        end
        if (read_fixed && read_age_q != 0) begin
          a_read_step :
          assert (u_dut.rpos_s2 == (u_dut.valid_s2 ? lrx_pos_inc(rpos_q[0]) : rpos_q[0]));
        end
        if (read_fixed && read_age_q == 2'd3) begin
          a_read_pipe :
          assert (u_dut.u_reorder.rpos_s5 == rpos_q[2] && u_dut.u_reorder.valid_s5 == valid_q[2]);
        end
      end

      // The followed lane writes line position p at the address the read of p uses, and its
      // buffer address keeps the line distance, so the deskew proof's window holds.
      wire [LRX_POS_W-1:0] offset = offsets[LRX_POS_W*lane_q+:LRX_POS_W];
      wire [ADDR_W-1:0] offset_addr = offset_addrs[ADDR_W*lane_q+:ADDR_W];
      wire [LRX_POS_W-1:0] ahead = lrx_pos_sub(offset, read_offset);
      wire [ADDR_W-1:0] write_addr = u_dut.waddr_s1 + offset_addr;
      wire [ADDR_W-1:0] addr_ahead = offset_addr - u_dut.read_offset_addr;
      wire lane_fits = in_range(offset) && offset_addr == line_addr(offset);

      always @* begin
        if (started_q && rst_n && lane_fits) begin
          a_lane_addr : assert (write_addr == line_addr(lrx_pos_add(u_dut.wpos_s1, offset)));
        end
        if (read_fixed && lane_fits && ahead[LRX_POS_W-1:LRX_WORD_W] == 0) begin
          a_window : assert (addr_ahead == ahead[ADDR_W-1:0]);
        end
      end

    end else if (PART == SLOT || PART == WORD) begin : g_slot

      // Every lane's increment slot at stage 3, and the crossbar's one-hot selects at stage 4. The
      // word proof takes as given the column of every lane, which the slot proof checks, and rows
      // with at most one lane, which follows from a_lane_select and a_slot_unique.
      wire map_held = steady && age_q != 0;

      for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_lane
        wire [KD_LANE_ID_W-1:0] id = ids[KD_LANE_ID_W*lane_gen+:KD_LANE_ID_W];
        wire [KD_LANE_ID_W-1:0] slot_s3 = u_dut.slot_s3[KD_LANE_ID_W*lane_gen+:KD_LANE_ID_W];
        wire [KD_LANE_ID_W-1:0] slot_s4 = slot_of(id, u_dut.rpos_s4);
        wire [LANES-1:0] row = u_dut.select_s4[LANES*lane_gen+:LANES];
        reg [LANES-1:0] column;
        integer slot_idx;

        always @* begin
          for (slot_idx = 0; slot_idx < LANES; slot_idx = slot_idx + 1) begin
            column[slot_idx] = u_dut.select_s4[LANES*slot_idx+lane_gen];
          end
        end

        if (PART == SLOT) begin : g_prove
          always @* begin
            if (steady) begin
              a_slot_map : assert (slot_s3 == slot_of(id, u_dut.rpos_s3));
            end
            if (map_held) begin
              a_lane_select : assert (column == {{(LANES - 1) {1'b0}}, 1'b1} << slot_s4);
            end
          end
        end else begin : g_take
          always @* begin
            if (map_held) begin
              assume (column == {{(LANES - 1) {1'b0}}, 1'b1} << slot_s4);
              assume ((row & (row - 1'b1)) == 0);
            end
          end
        end
      end

      if (PART == SLOT) begin : g_map

        // No two lanes share a slot. We check that two lanes, both free, never get the same slot,
        // and a_lane_select gives every lane the select of its own slot. Stated on the selects of
        // all 20 rows at once the check did not finish in five minutes.
        wire [KD_LANE_ID_W-1:0] other_q;
        wire [KD_LANE_ID_W-1:0] other_id = ids[KD_LANE_ID_W*other_q+:KD_LANE_ID_W];

        always @* begin
          assume (other_q < LANES && other_q != lane_q);
        end

        always @* begin
          if (steady) begin
            a_slot_unique :
            assert (slot_of(logical, u_dut.rpos_s4) != slot_of(other_id, u_dut.rpos_s4));
          end
        end

        always @* begin
          if (steady && old) begin
            a_aligned : assert (u_dut.u_reorder.aligned_s5);
          end
        end

        // the aligned flag down the read pipeline, one stage a cycle
        always @* begin
          if (steady && age_q >= 3'd1) begin
            h_aligned_s2 : assert (u_dut.aligned_s2);
          end
          if (steady && age_q >= 3'd2) begin
            h_aligned_s3 : assert (u_dut.aligned_s3);
          end
          if (steady && age_q >= 3'd3) begin
            h_aligned_s4 : assert (u_dut.aligned_s4);
          end
        end

      end else begin : g_word

        // the followed lane's word one cycle on, in its slot of the crossbar's register
        reg [KD_LANE_W-1:0] word_q;

        always @(posedge clk) begin
          word_q <= u_dut.lanes_s4[KD_LANE_W*lane_q+:KD_LANE_W];
        end

        wire [LRX_POS_W-1:0] rpos_s5 = u_dut.u_reorder.rpos_s5;
        wire [KD_LANE_ID_W-1:0] slot_s5 = slot_of(logical, rpos_s5);
        wire [KD_LANE_W*LANES-1:0] slots_s5 = u_dut.u_reorder.slots_s5;

        always @* begin
          if (steady && age_q >= 3'd2) begin
            a_word_slot : assert (slots_s5[KD_LANE_W*slot_s5+:KD_LANE_W] == word_q);
          end
        end

        always @* begin
          c_word_slot : cover (steady && old && u_dut.u_reorder.valid_s5 && rpos_s5 == pos_q);
        end
      end

    end else begin : g_whole

      // every buffer keeps the entry of the followed word's address
      for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_watch
        always @* begin
          assume (u_dut.u_deskew.g_lane[lane_gen].u_ram.watch == line_addr(pos_q));
        end
      end

      // the followed word, once written inside the stretch
      wire [KD_LANE_W-1:0] lane_word = u_dut.aligned_s1[KD_LANE_W*lane_q+:KD_LANE_W];
      wire [LRX_POS_W-1:0] lane_offset = offsets[LRX_POS_W*lane_q+:LRX_POS_W];
      wire write_now = steady && u_dut.valid_s1 && lrx_pos_add(u_dut.wpos_s1, lane_offset) == pos_q;

      // valid words since the stretch began, so that a read late enough in it has had its write
      reg [LRX_WORD_W-1:0] stretch_words_q;
      wire stretch_long = stretch_words_q > DIST_MAX + 1;
      wire group_inside = stretch_words_q > KD_GROUP_WORDS;

      always @(posedge clk) begin
        if (!steady) begin
          stretch_words_q <= 0;
        end else if (u_dut.valid_s1 && !stretch_long) begin
          stretch_words_q <= stretch_words_q + 1'b1;
        end
      end

      wire                 read_now = steady && u_dut.read_s2 && u_dut.rpos_s2 == pos_q;
      reg                  written_q;
      reg                  read_q;
      reg  [KD_LANE_W-1:0] word_q;

      always @(posedge clk) begin
        if (!steady) begin
          written_q <= 1'b0;
          read_q    <= 1'b0;
        end else begin
          if (write_now) begin
            written_q <= 1'b1;
            word_q    <= lane_word;
          end
          if (read_now && written_q && group_inside) begin
            read_q <= 1'b1;
          end
        end
      end

      // the followed word as the deskew buffer gives it out, two cycles after its read
      reg [1:0] read_pipe_q;

      always @(posedge clk) begin
        read_pipe_q <= {read_pipe_q[0], read_now && written_q};
      end

      // lane word k holds bytes 2(k mod 8) and 2(k mod 8) + 1 of its increment
      wire [KD_LANE_ID_W-1:0] slot = slot_of(logical, pos_q);
      wire [8:0] group_byte = 9'd16 * slot + 9'd2 * pos_word[2:0];
      wire [2:0] group_word = group_byte / 9'd40;
      wire [5:0] word_byte = group_byte - 9'd40 * group_word;
      wire [LRX_WORD_W-1:0] frame_word = {pos_word[LRX_WORD_W-1:3], group_word};

      wire out_here = out_valid && out_sb[KD_SB_FNUM_LSB+:KD_SB_FNUM_W] == pos_frame &&
          out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W] == frame_word;
      wire [15:0] out_pair = out_data[KD_WORD_W-1-8*word_byte-:16];
      wire [15:0] expected = (frame_word == 0 && word_byte == KD_FAS_LLM_BYTE - 1) ?
          {word_q[15:8], KD_OA2} : word_q;

      // A group read partly before the stretch leaves unaligned as a whole, so the place is checked
      // for words read once the stretch holds a group.
      always @* begin
        if (steady && read_pipe_q[1]) begin
          a_word_read : assert (u_dut.lanes_s4[KD_LANE_W*lane_q+:KD_LANE_W] == word_q);
        end
        if (steady && read_now) begin
          a_read_after_write : assert (written_q || !stretch_long);
        end
        if (steady && read_q && out_here) begin
          a_word_aligned : assert (out_sb[KD_SB_LALIGN]);
          a_word_placed : assert (out_pair == expected);
        end
      end

      always @* begin
        c_steady : cover (steady);
        c_written : cover (steady && written_q);
        c_word_out : cover (steady && read_q && out_here);
      end

    end
  endgenerate

endmodule
