// Formal harness for the deskew buffers and the reorder stage, with the lane and lock units cut so
// that their outputs are free, and the RAMs kept at one address each
module kd_fv_lrx #(
    parameter CHECK_PLACE = 1
) (
    input wire         clk,
    input wire         rst_n,
    input wire         in_valid,
    input wire [319:0] in_data
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_lrx.vh"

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

  // the lane word followed: physical lane and line position, left undriven for the proof script
  // to make free constants
  wire [KD_LANE_ID_W-1:0] lane_q;
  wire [   LRX_POS_W-1:0] pos_q;

  wire [LRX_FRAME_W-1:0] pos_frame = pos_q[LRX_POS_W-1:LRX_WORD_W];
  wire [ LRX_WORD_W-1:0] pos_word = pos_q[LRX_WORD_W-1:0];

  // line position to buffer address, counted from frame 0 word 0
  function automatic [ADDR_W-1:0] line_addr(input [LRX_POS_W-1:0] pos);
    reg [LRX_POS_W+8:0] words;
    begin
      words = pos[LRX_POS_W-1:LRX_WORD_W] * KD_LANE_FRAME_WORDS + pos[LRX_WORD_W-1:0];
      line_addr = words[ADDR_W-1:0];
    end
  endfunction

  always @* begin
    assume (lane_q < LANES && pos_frame < KD_LLM_MOD && pos_word < KD_LANE_FRAME_WORDS);
  end

  // every buffer keeps the entry of the followed word's address
  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_watch
      always @* begin
        assume (u_dut.u_deskew.g_lane[lane_gen].u_ram.watch == line_addr(pos_q));
      end
    end
  endgenerate

  // What the lock promises while the group is aligned: every lane firm and feeding, on its own
  // logical lane, its buffer address matching its line position, and between the read margin and
  // the skew limit ahead of the read pointer.
  wire [KD_LANE_ID_W*LANES-1:0] ids = u_dut.lane_id;
  wire [   LRX_POS_W*LANES-1:0] offsets = u_dut.lane_offset;
  wire [      ADDR_W*LANES-1:0] offset_addrs = u_dut.lane_offset_addr;
  wire [         LRX_POS_W-1:0] read_offset = u_dut.read_offset;
  wire [             LANES-1:0] lane_ok;

  generate
    for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_promise
      wire [KD_LANE_ID_W-1:0] id = ids[KD_LANE_ID_W*lane_gen+:KD_LANE_ID_W];
      wire [LRX_POS_W-1:0] offset = offsets[LRX_POS_W*lane_gen+:LRX_POS_W];
      wire [LRX_POS_W-1:0] ahead = lrx_pos_sub(offset, read_offset);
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

      assign lane_ok[lane_gen] = u_dut.lane_state[2*lane_gen+:2] == LRX_FIRM && id < LANES && distinct &&
          offset[LRX_POS_W-1:LRX_WORD_W] < KD_LLM_MOD &&
          offset[LRX_WORD_W-1:0] < KD_LANE_FRAME_WORDS &&
          offset_addrs[ADDR_W*lane_gen+:ADDR_W] == line_addr(
          offset
      ) && ahead[LRX_POS_W-1:LRX_WORD_W] == 0 && ahead[LRX_WORD_W-1:0] >= DIST_MIN &&
          ahead[LRX_WORD_W-1:0] <= DIST_MAX;
    end
  endgenerate

  wire steady_now = rst_n && started_q && u_dut.aligned && (&lane_lock) && (&lane_ok) &&
      (&u_dut.feed_s1) &&
      read_offset[LRX_POS_W-1:LRX_WORD_W] < KD_LLM_MOD &&
      read_offset[LRX_WORD_W-1:0] < KD_LANE_FRAME_WORDS;

  // A steady stretch keeps every lane's identity and offset and the read offset unchanged.
  reg steady_q;
  reg [KD_LANE_ID_W*LANES-1:0] ids_q;
  reg [LRX_POS_W*LANES-1:0] offsets_q;
  reg [LRX_POS_W-1:0] read_offset_q;

  wire same = ids == ids_q && offsets == offsets_q && read_offset == read_offset_q;
  wire steady = steady_now && steady_q && same;

  always @(posedge clk) begin
    steady_q      <= steady_now;
    ids_q         <= ids;
    offsets_q     <= offsets;
    read_offset_q <= read_offset;
  end

  // the followed word, once written inside the stretch
  wire [KD_LANE_W-1:0] lane_word = u_dut.aligned_s1[KD_LANE_W*lane_q+:KD_LANE_W];
  wire [LRX_POS_W-1:0] lane_offset = offsets[LRX_POS_W*lane_q+:LRX_POS_W];
  wire write_now = steady && u_dut.valid_s1 && lane_lock[lane_q] && lrx_pos_add(
      u_dut.wpos_s1, lane_offset
  ) == pos_q;
  // valid words since the stretch began, so that a read late enough in it has had its write in it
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

  wire                 read_now = steady && u_dut.valid_s2 && u_dut.rpos_s2 == pos_q;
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

  always @* begin
    if (steady && read_pipe_q[1]) begin
      a_word_read : assert (u_dut.lanes_s4[KD_LANE_W*lane_q+:KD_LANE_W] == word_q);
    end
  end

  // Its place in the frame: logical lane L carries slot (L - frame) mod 20 of each group of 20
  // increments, and lane word k holds bytes 2(k mod 8) and 2(k mod 8) + 1 of that increment.
  wire [KD_LANE_ID_W-1:0] logical = ids[KD_LANE_ID_W*lane_q+:KD_LANE_ID_W];
  wire [KD_LANE_ID_W-1:0] rotation = lrx_mod20(pos_frame);
  wire [KD_LANE_ID_W-1:0] slot = (logical >= rotation) ? logical - rotation :
      logical + LANES[KD_LANE_ID_W-1:0] - rotation;
  wire [8:0] group_byte = 9'd16 * slot + 9'd2 * pos_word[2:0];
  wire [2:0] group_word = group_byte / 9'd40;
  wire [5:0] word_byte = group_byte - 9'd40 * group_word;
  wire [LRX_WORD_W-1:0] frame_word = {pos_word[LRX_WORD_W-1:3], group_word};

  wire out_here = out_valid && out_sb[KD_SB_FNUM_LSB+:KD_SB_FNUM_W] == pos_frame &&
      out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W] == frame_word;
  wire [15:0] out_pair = out_data[KD_WORD_W-1-8*word_byte-:16];
  wire [15:0] expected = (frame_word == 0 && word_byte == KD_FAS_LLM_BYTE - 1) ?
      {word_q[15:8], KD_OA2} : word_q;

  // While the stretch lasts, the followed word is read after it was written and leaves aligned, in
  // its own place of its frame. A group read partly before the stretch leaves unaligned as a whole,
  // so the place is checked for words read once the stretch holds a group.
  always @* begin
    if (steady && read_now) begin
      a_read_after_write : assert (written_q || !stretch_long);
    end
    if (CHECK_PLACE && steady && read_q && out_here) begin
      a_word_aligned : assert (out_sb[KD_SB_LALIGN]);
      a_word_placed : assert (out_pair == expected);
    end
  end

  always @* begin
    c_steady : cover (steady);
    c_written : cover (steady && written_q);
    c_word_out : cover (steady && read_q && out_here);
  end

endmodule
