// Formal harness for the read side of the lane receiver: read pointer, increment slots and
// crossbar, with the lane units, the lock arbiter and the deskew buffers cut
module kd_fv_lrx_reorder (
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
  localparam GROUP = KD_GROUP_WORDS;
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

  // the write position and its buffer address
  always @* begin
    if (started_q && rst_n) begin
      a_write_pos : assert (in_range(u_dut.wpos_s1) && u_dut.waddr_s1 == line_addr(u_dut.wpos_s1));
    end
  end

  // The lock's promises while the group is aligned, as in the deskew proof, and the deskew
  // buffers' own: every word read carries its feed mark.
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
      wire [ADDR_W-1:0] addr_ahead = offset_addrs[ADDR_W*lane_gen+:ADDR_W] - u_dut.read_offset_addr;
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
          in_range(
          offset
      ) && offset_addrs[ADDR_W*lane_gen+:ADDR_W] == line_addr(
          offset
      ) && ahead[LRX_POS_W-1:LRX_WORD_W] == 0 && ahead[LRX_WORD_W-1:0] >= DIST_MIN &&
          ahead[LRX_WORD_W-1:0] <= DIST_MAX;

      // the buffer addresses keep the line distance, so the deskew proof's window holds
      always @* begin
        if (steady) begin
          a_window : assert (addr_ahead == ahead[ADDR_W-1:0]);
        end
      end
    end
  endgenerate

  wire steady_now = rst_n && started_q && u_dut.aligned && (&lane_lock) && (&lane_ok) &&
      (&u_dut.feed_s4) && in_range(
      read_offset
  );

  reg steady_q;
  reg [KD_LANE_ID_W*LANES-1:0] ids_q;
  reg [LRX_POS_W-1:0] read_offset_q;

  wire same = ids == ids_q && read_offset == read_offset_q;
  assign steady = steady_now && steady_q && same;

  always @(posedge clk) begin
    steady_q      <= steady_now;
    ids_q         <= ids;
    read_offset_q <= read_offset;
  end

  // the read address is the line position read, modulo the buffer depth
  always @* begin
    if (steady) begin
      a_read_addr : assert (u_dut.raddr_s2 == line_addr(u_dut.rpos_s2));
    end
  end

  // cycles since the stretch began
  reg  [2:0] age_q;
  wire       old = age_q == 3'd4;

  always @(posedge clk) begin
    if (!steady) begin
      age_q <= 3'd0;
    end else begin
      if (!old) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // the lane word followed: physical lane and line position read, left undriven for the proof
  // script to make free constants
  wire [KD_LANE_ID_W-1:0] lane_q;
  wire [   LRX_POS_W-1:0] pos_q;
  wire [ LRX_FRAME_W-1:0] pos_frame = pos_q[LRX_POS_W-1:LRX_WORD_W];
  wire [  LRX_WORD_W-1:0] pos_word = pos_q[LRX_WORD_W-1:0];

  always @* begin
    assume (lane_q < LANES && in_range(pos_q));
  end

  // taken as the deskew buffer gives it out
  wire                 take_now = steady && old && u_dut.valid_s4 && u_dut.rpos_s4 == pos_q;
  reg                  taken_q;
  reg  [KD_LANE_W-1:0] word_q;

  always @(posedge clk) begin
    if (!steady) begin
      taken_q <= 1'b0;
    end else if (take_now) begin
      taken_q <= 1'b1;
      word_q  <= u_dut.lanes_s4[KD_LANE_W*lane_q+:KD_LANE_W];
    end
  end

  // Its increment slot: logical lane L carries slot (L - frame) mod 20 of each group of 20
  // increments.
  wire [KD_LANE_ID_W-1:0] logical = ids[KD_LANE_ID_W*lane_q+:KD_LANE_ID_W];
  wire [KD_LANE_ID_W-1:0] rotation = lrx_mod20(pos_frame);
  wire [KD_LANE_ID_W-1:0] slot = (logical >= rotation) ? logical - rotation :
      logical + LANES[KD_LANE_ID_W-1:0] - rotation;
  wire [LRX_POS_W-1:0] rpos_s5 = u_dut.u_reorder.rpos_s5;
  wire valid_s5 = u_dut.u_reorder.valid_s5;
  wire [KD_LANE_W*LANES-1:0] slots_s5 = u_dut.u_reorder.slots_s5;

  always @* begin
    if (started_q) begin
      h_counts : assert (age_q <= 3'd4 && (!taken_q || old));
    end
    if (steady && old) begin
      a_aligned : assert (u_dut.u_reorder.aligned_s5);
    end
    if (steady && taken_q && rpos_s5 == pos_q && valid_s5) begin
      a_word_slot : assert (slots_s5[KD_LANE_W*slot+:KD_LANE_W] == word_q);
    end
  end

  always @* begin
    c_word_slot : cover (steady && taken_q && rpos_s5 == pos_q && valid_s5);
  end

endmodule
