// Formal harness for one lane of the deskew buffers, with the receiver's pointers rebuilt around it
module kd_fv_lrx_deskew #(
    parameter LANE = 0
) (
    input wire             clk,
    input wire             rst_n,
    input wire             valid_s0,
    input wire [     19:0] lane_write,
    input wire [ 7*20-1:0] lane_offset_addr,
    input wire [16*20-1:0] lane_data_s1,
    input wire [     19:0] lane_feed_s1,
    input wire [      6:0] read_offset_addr
);

  `include "kd_frame.vh"
  `include "kd_lrx.vh"

  localparam LANES = KD_LANES;
  localparam ADDR_W = KD_DESKEW_ADDR_W;
  localparam CODE_W = KD_LANE_W + 7;
  localparam [ADDR_W-1:0] DIST_MIN = LRX_READ_MARGIN;
  localparam [ADDR_W-1:0] DIST_MAX = LRX_READ_MARGIN + KD_SKEW_MAX;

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

  // write and read pointers as the receiver keeps them
  reg              valid_s1;
  reg              valid_s2;
  reg [ADDR_W-1:0] waddr_s1;
  reg [ADDR_W-1:0] raddr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      waddr_s1 <= {ADDR_W{1'b0}};
    end else begin
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      if (valid_s0) begin
        waddr_s1 <= waddr_s1 + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    raddr_s2 <= waddr_s1 + read_offset_addr;
  end

  wire [KD_LANE_W*LANES-1:0] data_s4;
  wire [          LANES-1:0] feed_s4;
  wire [          LANES-1:0] err_single_s4;
  wire [          LANES-1:0] err_double_s4;

  kd_lrx_deskew u_deskew (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_s1        (valid_s1),
      .waddr_s1        (waddr_s1),
      .lane_write      (lane_write),
      .lane_offset_addr(lane_offset_addr),
      .lane_data_s1    (lane_data_s1),
      .lane_feed_s1    (lane_feed_s1),
      .inj_ecc_single  (1'b0),
      .inj_ecc_double  (1'b0),
      .read_s2         (valid_s2),
      .raddr_s2        (raddr_s2),
      .data_s4         (data_s4),
      .feed_s4         (feed_s4),
      .err_single_s4   (err_single_s4),
      .err_double_s4   (err_double_s4),
      .overflow_s3     ()
  );

  // the followed lane, and the buffer address left undriven for the proof script to make a free
  // constant
  wire [KD_LANE_ID_W-1:0] lane_q = LANE;
  wire [      ADDR_W-1:0] addr_q;

  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_watch
      always @* begin
        assume (u_deskew.g_lane[lane_gen].u_ram.watch == addr_q);
      end
    end
  endgenerate

  // A stretch keeps the lane writing every word at a fixed offset, and the read offset fixed, with
  // the lane between the read margin and the skew limit ahead of the read pointer.
  wire [ADDR_W-1:0] offset = lane_offset_addr[ADDR_W*lane_q+:ADDR_W];
  wire [ADDR_W-1:0] ahead = offset - read_offset_addr;
  reg [ADDR_W-1:0] offset_q;
  reg [ADDR_W-1:0] read_offset_q;
  reg steady_q;

  wire steady_now = rst_n && started_q && lane_write[lane_q] && ahead >= DIST_MIN && ahead <= DIST_MAX;
  wire steady = steady_now && steady_q && offset == offset_q && read_offset_addr == read_offset_q;

  always @(posedge clk) begin
    steady_q      <= steady_now;
    offset_q      <= offset;
    read_offset_q <= read_offset_addr;
  end

  // valid words since the stretch began
  reg  [ADDR_W-1:0] stretch_words_q;
  wire              stretch_long = stretch_words_q > DIST_MAX + 1;

  always @(posedge clk) begin
    if (!steady) begin
      stretch_words_q <= 0;
    end else if (valid_s1 && !stretch_long) begin
      stretch_words_q <= stretch_words_q + 1'b1;
    end
  end

  // the last word written at the followed address in the stretch, and whether it was read
  wire                 write_now = steady && valid_s1 && waddr_s1 + offset == addr_q;
  wire                 read_now = steady && valid_s2 && raddr_s2 == addr_q;
  reg                  written_q;
  reg                  read_q;
  reg  [KD_LANE_W-1:0] word_q;
  reg                  feed_q;

  always @(posedge clk) begin
    if (!steady) begin
      written_q <= 1'b0;
      read_q    <= 1'b0;
    end else begin
      if (write_now) begin
        written_q <= 1'b1;
        read_q    <= 1'b0;
        word_q    <= lane_data_s1[KD_LANE_W*lane_q+:KD_LANE_W];
        feed_q    <= lane_feed_s1[lane_q];
      end else if (read_now && written_q) begin
        read_q <= 1'b1;
      end
    end
  end

  // the entry read, as the buffer gives it out two cycles later
  reg [          1:0] read_pipe_q;
  reg [KD_LANE_W-1:0] word_pipe_q [0:1];
  reg [          1:0] feed_pipe_q;

  always @(posedge clk) begin
    if (!steady) begin
      read_pipe_q <= 2'b00;
    end else begin
      read_pipe_q <= {read_pipe_q[0], read_now && written_q};
    end
    word_pipe_q[0] <= word_q;
    word_pipe_q[1] <= word_pipe_q[0];
    feed_pipe_q    <= {feed_pipe_q[0], feed_q};
  end

  always @* begin
    if (steady && read_now) begin
      a_read_after_write : assert (written_q || !stretch_long);
      a_read_once : assert (!(written_q && read_q));
    end
    if (steady && write_now && written_q) begin
      a_read_before_overwrite : assert (read_q || read_now);
    end
    if (steady && read_pipe_q[1]) begin
      a_word_read :
      assert (data_s4[KD_LANE_W*lane_q+:KD_LANE_W] == word_pipe_q[1] &&
          feed_s4[lane_q] == feed_pipe_q[1] && !err_single_s4[lane_q] && !err_double_s4[lane_q]);
    end
  end


  // Helpers for the induction, tying the records above to the pointers, the RAM and the pipelines.
  // Words counts the lane words in stage 1 after the followed write, so the latest word is
  // words + valid_s1 behind it.
  reg  [       7:0] words_q;
  wire [ADDR_W-1:0] write_addr = addr_q - offset_q;
  wire [ADDR_W-1:0] latest = waddr_s1 - write_addr;
  wire [       7:0] distance = {1'b0, ahead};

  always @(posedge clk) begin
    if (write_now) begin
      words_q <= 8'd0;
    end else if (valid_s1 && words_q != 8'hff) begin
      words_q <= words_q + 1'b1;
    end
  end

  wire [CODE_W-1:0] code_q;
  wire [CODE_W-1:0] code_pipe;

  kd_secded_enc #(
      .DATA_W (KD_LANE_W + 1),
      .CHECK_W(6)
  ) u_code (
      .data({feed_q, word_q}),
      .code(code_q)
  );

  kd_secded_enc #(
      .DATA_W (KD_LANE_W + 1),
      .CHECK_W(6)
  ) u_code_pipe (
      .data({feed_pipe_q[0], word_pipe_q[0]}),
      .code(code_pipe)
  );

  always @* begin
    if (started_q && rst_n) begin
      h_no_injection : assert (!u_deskew.inj_single_pending && !u_deskew.inj_double_pending);
    end
    if (steady) begin
      h_read_addr : assert (raddr_s2 == waddr_s1 - valid_s1 + read_offset_q);
      h_unwritten :
      assert (written_q || ADDR_W'(waddr_s1 - valid_s1 - write_addr) >= stretch_words_q);
      h_read_pipe : assert (read_pipe_q == 2'b00 || written_q);
    end
    if (steady && written_q) begin
      h_latest :
      assert ({1'b0, latest} == words_q + valid_s1 || (latest == 0 && valid_s1 && words_q == 127));
      h_window : assert (words_q + valid_s1 <= 128);
      h_read_q : assert (read_q == (words_q >= distance + valid_s2));
    end
  end

  generate
    for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_helper
      always @* begin
        if (steady && written_q && lane_q == lane_gen) begin
          if (u_deskew.g_lane[lane_gen].write_s2 && u_deskew.g_lane[lane_gen].waddr_s2 == addr_q) begin
            h_pending : assert (u_deskew.g_lane[lane_gen].wdata_s2 == code_q && words_q == 0);
          end else begin
            h_kept : assert (u_deskew.g_lane[lane_gen].u_ram.kept == code_q);
          end
        end
        if (steady && read_pipe_q[0] && lane_q == lane_gen) begin
          h_read_data : assert (u_deskew.g_lane[lane_gen].rdata_s3 == code_pipe);
        end
      end
    end
  endgenerate

  always @* begin
    c_word_read : cover (steady && read_pipe_q[1] && feed_pipe_q[1]);
  end

endmodule
