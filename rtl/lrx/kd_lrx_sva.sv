// kd_lrx checks

module kd_lrx_sva (
    clk,
    rst_n,
    in_valid,
    out_valid,
    out_data,
    out_sof,
    out_widx,
    out_fnum,
    out_lalign,
    lane_lock,
    lane_align,
    lane_state,
    lane_id,
    lane_offset,
    read_offset,
    lane_hit,
    lane_miss,
    commit,
    commit_relock,
    ev_skew_err,
    lane_overflow
);

  // The position functions and lane states come from the receiver's constant file, so it is read
  // whole, and the constants that only the receiver uses stay waived.
  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_lrx.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic in_valid;
  input logic out_valid;
  input logic [KD_WORD_W-1:0] out_data;
  input logic out_sof;
  input logic [KD_WIDX_W-1:0] out_widx;
  input logic [LRX_FRAME_W-1:0] out_fnum;
  input logic out_lalign;
  input logic [KD_LANES-1:0] lane_lock;
  input logic lane_align;
  input logic [2*KD_LANES-1:0] lane_state;
  input logic [KD_LANES*KD_LANE_ID_W-1:0] lane_id;
  input logic [KD_LANES*LRX_POS_W-1:0] lane_offset;
  input logic [LRX_POS_W-1:0] read_offset;
  input logic [KD_LANES-1:0] lane_hit;
  input logic [KD_LANES-1:0] lane_miss;
  input logic [KD_LANES-1:0] commit;
  input logic commit_relock;
  input logic ev_skew_err;
  input logic [KD_LANES-1:0] lane_overflow;

  // disable iff reads the reset through this wire, because lint takes a reset that a clocked
  // property reads for a synchronous one
  wire in_reset = !rst_n;

  localparam DELAY = 6;

  // A provisional lane stops feeding after its grace, and the read pointer
  // reaches its last fed word within a buffer length.
  localparam PROV_HELD = LRX_PROV_GRACE + KD_DESKEW_DEPTH + 2;

  // one word out for every word in, at a fixed delay
  a_fixed_delay :
  assert property (@(posedge clk) disable iff (in_reset) ##DELAY out_valid == $past(
      in_valid, DELAY
  ));

  a_valid_known :
  assert property (@(posedge clk) disable iff (in_reset) !$isunknown(out_valid));

  // output grid
  a_sof_at_word0 :
  assert property (@(posedge clk) disable iff (in_reset) out_valid |-> out_sof == (out_widx == 9'd0));

  a_grid_range :
  assert property (@(posedge clk) disable iff (in_reset)
    out_valid |-> out_widx < 9'd408 && out_fnum < 8'd240);

  a_zero_unaligned :
  assert property (@(posedge clk) disable iff (in_reset) out_valid && !out_lalign |-> out_data == '0);

  a_data_known :
  assert property (@(posedge clk) disable iff (in_reset) out_valid && out_lalign |-> !$isunknown(
      out_data
  ));

  // alignment needs every lane locked, each on its own logical lane
  a_align_locked :
  assert property (@(posedge clk) disable iff (in_reset) lane_align |-> &lane_lock);

  // the skew error counts once per excursion
  logic skew_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) skew_seen <= 1'b0;
    else if (lane_align) skew_seen <= 1'b0;
    else if (ev_skew_err) skew_seen <= 1'b1;
  end

  a_skew_once :
  assert property (@(posedge clk) disable iff (in_reset) ev_skew_err |-> !skew_seen);

  // The second-slip rule and the stopped reads while not aligned keep every
  // deskew write buffer from overflowing, so the overflow response is only a
  // backstop.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) lane_overflow == '0);

  // Cuts as the specification defines them, from the lanes' own FAS hits
  // and misses, the lanes whose lock is older than the last cut, and
  // whether the line looks alive to a provisional lane.
  logic [KD_LANES-1:0] lock_before_cut;
  logic [KD_LANES-1:0] relocked_in_run;
  logic [         1:0] miss_run;
  logic                cut_seen;
  logic                cut_q;
  logic                old_found;
  wire  [KD_LANES-1:0] miss_counted = lane_miss & ~lock_before_cut;

  assign cut_seen = (miss_counted != '0) && (lane_hit == '0) && (miss_run == 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_run <= 2'd0;
      cut_q <= 1'b0;
      old_found <= 1'b0;
      lock_before_cut <= '0;
      relocked_in_run <= '0;
    end else begin
      cut_q <= cut_seen;
      if (lane_hit != '0) miss_run <= 2'd0;
      else if (miss_counted != '0 && miss_run != 2'd2) miss_run <= miss_run + 2'd1;
      if (cut_seen) old_found <= 1'b0;
      else if ((lane_hit & lock_before_cut) != '0) old_found <= 1'b1;
      for (int lane = 0; lane < 20; lane++) begin
        if (lane_hit[lane] || (commit[lane] && commit_relock)) lock_before_cut[lane] <= 1'b0;
        else if (cut_q && !relocked_in_run[lane]) lock_before_cut[lane] <= 1'b1;
        if (commit[lane] && commit_relock) relocked_in_run[lane] <= (miss_run != 2'd0);
        else if (miss_run == 2'd0) relocked_in_run[lane] <= 1'b0;
      end
    end
  end

  a_align_after_cut :
  assert property (@(posedge clk) disable iff (in_reset) $rose(
      lane_align
  ) |-> lock_before_cut == '0);

  // read pointer margin
  function automatic logic signed [LRX_DIST_W:0] read_dist(int lane);
    logic [LRX_DIST_W:0] span = lrx_pos_dist(lane_offset[LRX_POS_W*lane+:LRX_POS_W], read_offset);
    return span[LRX_DIST_W] ? 12'sh7FF : $signed({span[LRX_DIST_W-1], span[LRX_DIST_W-1:0]});
  endfunction

  logic signed [LRX_DIST_W:0] margin_now;

  always_comb begin
    margin_now = 12'sh7FF;
    for (int lane = 0; lane < 20; lane++)
    if (read_dist(lane) < margin_now) margin_now = read_dist(lane);
  end

  a_align_margin :
  assert property (@(posedge clk) disable iff (in_reset) $rose(lane_align) |-> margin_now == 2);

  generate
    for (genvar lane = 0; lane < 20; lane++) begin : g_lane
      int  prov_run;
      wire alive = lock_before_cut[lane] ? old_found : (miss_run == 2'd0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) prov_run <= 0;
        else if (lane_state[2*lane+:2] != LRX_PROV || alive) prov_run <= 0;
        else if (in_valid && prov_run < PROV_HELD) prov_run <= prov_run + 1;
      end

      // no aligned word from a lane held back that long
      a_prov_held :
      assert property (@(posedge clk) disable iff (in_reset)
        in_valid && prov_run >= PROV_HELD && lane_state[2*lane+:2] == LRX_PROV |->
          ##DELAY !out_lalign);

      // a lock older than the last cut is provisional
      a_old_lock_prov :
      assert property (@(posedge clk) disable iff (in_reset) lock_before_cut[lane] && $past(
          lock_before_cut[lane]
      ) |-> lane_state[2*lane+:2] != LRX_FIRM);

      // every firm lane stays inside the buffer while the group is aligned
      a_read_window :
      assert property (@(posedge clk) disable iff (in_reset)
        lane_align && lane_state[2*lane+:2] == LRX_FIRM |->
          read_dist(
          lane
      ) >= 1 && read_dist(
          lane
      ) <= KD_DESKEW_DEPTH - 1);

      a_id_range :
      assert property (@(posedge clk) disable iff (in_reset)
        lane_state[2*lane+:2] != 2'd0 |-> lane_id[5*lane+:5] < 5'd20);

      for (genvar other = lane + 1; other < 20; other++) begin : g_other
        a_ids_distinct :
        assert property (@(posedge clk) disable iff (in_reset) lane_align && !$past(
            lane_align
        ) |-> lane_id[5*lane+:5] != lane_id[5*other+:5]);
      end
    end
  endgenerate

endmodule

bind kd_lrx kd_lrx_sva u_kd_lrx_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .out_valid    (out_valid),
    .out_data     (out_data),
    .out_sof      (out_sb[KD_SB_SOF]),
    .out_widx     (out_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W]),
    .out_fnum     (out_sb[KD_SB_FNUM_LSB+:KD_SB_FNUM_W]),
    .out_lalign   (out_sb[KD_SB_LALIGN]),
    .lane_lock    (lane_lock),
    .lane_align   (lane_align),
    .lane_state   (lane_state),
    .lane_id      (lane_id),
    .lane_offset  (lane_offset),
    .read_offset  (read_offset),
    .lane_hit     (lane_hit_event),
    .commit       (commit),
    .commit_relock(commit_relock),
    .lane_miss    (lane_miss_event),
    .ev_skew_err  (ev_skew_err),
    .lane_overflow(overflow_s3)
);
