// Receive framing. We keep our own 408-word grid that follows the frame start
// from kd_lrx, check the FAS at every grid start for OOF and LOF, run the
// multiframe flywheel for OOM and LOM, and descramble. The flywheel MFAS, not
// the received byte, goes out in the sideband, so one errored MFAS byte moves
// nothing downstream.
module kd_frm_rx (
    clk,
    rst_n,
    cfg_lof_set,
    cfg_lof_clr,
    cfg_lom_set,
    cfg_lom_clr,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    oof,
    lof,
    oom,
    lom,
    ev_fas_err
);

  /* verilator lint_off UNUSEDPARAM */
  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_frm.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = 3;
  localparam [KD_WIDX_W-1:0] WIDX_LAST = KD_FRAME_WORDS - 1;
  localparam [CNT_W-1:0] OOF_LAST = KD_OOF_ERRORED - 1;
  localparam [CNT_W-1:0] IF_LAST = KD_IF_CORRECT - 1;
  localparam [CNT_W-1:0] OOM_LAST = KD_OOM_ERRORED - 1;
  localparam [CNT_W-1:0] IM_LAST = KD_IM_CORRECT - 1;
  localparam [8*KD_FAS_BYTES-1:0] FAS = {{3{KD_OA1}}, {3{KD_OA2}}};
  localparam [KD_PERSIST_W-1:0] PERSIST_MAX = {KD_PERSIST_W{1'b1}};

  // the sequence starts with the seed, so the MFAS byte is scrambled by its top bits
  localparam [KD_SB_MFAS_W-1:0] MFAS_SCR = KD_SCR_SEED[KD_SCR_W-1-:KD_SB_MFAS_W];

  input wire clk;
  input wire rst_n;
  input wire [KD_PERSIST_W-1:0] cfg_lof_set;
  input wire [KD_PERSIST_W-1:0] cfg_lof_clr;
  input wire [KD_PERSIST_W-1:0] cfg_lom_set;
  input wire [KD_PERSIST_W-1:0] cfg_lom_clr;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output wire out_valid;
  output wire [KD_WORD_W-1:0] out_data;
  output wire [KD_SB_W-1:0] out_sb;
  output reg oof;
  output reg lof;
  output reg oom;
  output reg lom;
  output reg ev_fas_err;

  // input register
  reg                 rx_valid_s1;
  reg [KD_WORD_W-1:0] rx_data_s1;
  reg [  KD_SB_W-1:0] rx_sb_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_s1 <= 1'b0;
    end else begin
      rx_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      rx_data_s1 <= in_data;
      rx_sb_s1   <= in_sb;
    end
  end

  // Grid, following the frame start from the lanes. A frame start on a word
  // that is not lane aligned comes from the lane unit's own read grid, and
  // following it would add a short frame to the LOF count after a reset.
  reg  [KD_WIDX_W-1:0] rx_widx_q;

  wire                 rx_sof_in = rx_sb_s1[KD_SB_SOF] & rx_sb_s1[KD_SB_LALIGN];
  wire [KD_WIDX_W-1:0] rx_widx = rx_sof_in ? {KD_WIDX_W{1'b0}} : rx_widx_q;
  wire                 rx_start = (rx_widx == {KD_WIDX_W{1'b0}});
  wire                 rx_jump = rx_sof_in & (rx_widx_q != {KD_WIDX_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_widx_q <= {KD_WIDX_W{1'b0}};
    end else if (rx_valid_s1) begin
      rx_widx_q <= (rx_widx == WIDX_LAST) ? {KD_WIDX_W{1'b0}} : rx_widx + 1'b1;
    end
  end

  // a grid start without a frame start from the lanes is an errored FAS
  wire rx_fas_ok = rx_sof_in & (rx_data_s1[KD_WORD_W-1-:8*KD_FAS_BYTES] == FAS);

  reg rx_valid_s2;
  reg rx_event_s2;
  reg rx_fas_ok_s2;
  reg rx_jump_s2;
  reg [KD_SB_MFAS_W-1:0] rx_mfas_s2;
  reg [KD_WORD_W-1:0] rx_data_s2;
  reg [KD_SB_W-1:0] rx_sb_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_s2 <= 1'b0;
      rx_event_s2 <= 1'b0;
    end else begin
      rx_valid_s2 <= rx_valid_s1;
      rx_event_s2 <= rx_valid_s1 & rx_start;
    end
  end

  always @(posedge clk) begin
    if (rx_valid_s1) begin
      rx_fas_ok_s2 <= rx_fas_ok;
      rx_jump_s2 <= rx_jump;
      rx_mfas_s2 <= rx_data_s1[KD_WORD_W-1-8*KD_MFAS_BYTE-:KD_SB_MFAS_W] ^ MFAS_SCR;
      rx_data_s2 <= rx_data_s1;
      rx_sb_s2 <= rx_sb_s1;
      rx_sb_s2[KD_SB_SOF] <= rx_start;
      rx_sb_s2[KD_SB_WIDX_LSB+:KD_SB_WIDX_W] <= rx_widx;
    end
  end

  // frame alignment
  reg [CNT_W-1:0] rx_fas_count_q;
  reg             rx_oof_next;
  reg [CNT_W-1:0] rx_fas_count_next;

  always @* begin
    rx_oof_next       = oof;
    rx_fas_count_next = rx_fas_count_q;
    if (rx_event_s2) begin
      if (oof == rx_fas_ok_s2) begin
        rx_fas_count_next = rx_fas_count_q + 1'b1;
        if (rx_fas_count_q == (oof ? IF_LAST : OOF_LAST)) begin
          rx_oof_next       = ~oof;
          rx_fas_count_next = {CNT_W{1'b0}};
        end
      end else begin
        rx_fas_count_next = {CNT_W{1'b0}};
      end
    end
  end

  // multiframe alignment
  reg  [KD_SB_MFAS_W-1:0] rx_mf_q;
  reg  [KD_SB_MFAS_W-1:0] rx_mf_prev_q;
  reg  [       CNT_W-1:0] rx_mf_count_q;
  reg                     rx_oom_next;
  reg  [       CNT_W-1:0] rx_mf_count_next;
  reg  [KD_SB_MFAS_W-1:0] rx_mf_next;
  reg                     rx_mf_realign;

  wire [KD_SB_MFAS_W-1:0] rx_mf_expect = rx_mf_q + 1'b1;
  wire                    rx_mf_match = (rx_mfas_s2 == rx_mf_expect);
  wire                    rx_mf_in_seq = (rx_mfas_s2 == rx_mf_prev_q + 1'b1);

  always @* begin
    rx_oom_next      = oom;
    rx_mf_count_next = rx_mf_count_q;
    rx_mf_next       = rx_mf_q;
    rx_mf_realign    = 1'b0;
    if (rx_event_s2) begin
      rx_mf_next = rx_mf_expect;
      if (!oom) begin
        rx_mf_count_next = rx_mf_match ? {CNT_W{1'b0}} : rx_mf_count_q + 1'b1;
        if (!rx_mf_match && rx_mf_count_q == OOM_LAST) begin
          rx_oom_next      = 1'b1;
          rx_mf_count_next = {CNT_W{1'b0}};
        end
      end else if (rx_mf_in_seq) begin
        rx_mf_count_next = rx_mf_count_q + 1'b1;
        if (rx_mf_count_q == IM_LAST) begin
          rx_oom_next      = 1'b0;
          rx_mf_count_next = {CNT_W{1'b0}};
          rx_mf_next       = rx_mfas_s2;
          rx_mf_realign    = ~rx_mf_match;
        end
      end else begin
        rx_mf_count_next = {CNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oof            <= 1'b1;
      oom            <= 1'b1;
      rx_fas_count_q <= {CNT_W{1'b0}};
      rx_mf_count_q  <= {CNT_W{1'b0}};
      rx_mf_q        <= {KD_SB_MFAS_W{1'b0}};
      rx_mf_prev_q   <= {KD_SB_MFAS_W{1'b0}};
      ev_fas_err     <= 1'b0;
    end else begin
      oof            <= rx_oof_next;
      oom            <= rx_oom_next;
      rx_fas_count_q <= rx_fas_count_next;
      rx_mf_count_q  <= rx_mf_count_next;
      rx_mf_q        <= rx_mf_next;
      ev_fas_err     <= rx_event_s2 & ~rx_fas_ok_s2;
      if (rx_event_s2) rx_mf_prev_q <= rx_mfas_s2;
    end
  end

  // LOF and LOM persistence
  reg [KD_PERSIST_W-1:0] rx_lof_persist_q;
  reg [KD_PERSIST_W-1:0] rx_lom_persist_q;
  reg rx_frame0_q;

  wire [KD_PERSIST_W-1:0] rx_lof_persist_inc = rx_lof_persist_q + (rx_lof_persist_q != PERSIST_MAX);
  wire [KD_PERSIST_W-1:0] rx_lom_persist_inc = rx_lom_persist_q + (rx_lom_persist_q != PERSIST_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lof              <= 1'b0;
      lom              <= 1'b0;
      rx_lof_persist_q <= {KD_PERSIST_W{1'b0}};
      rx_lom_persist_q <= {KD_PERSIST_W{1'b0}};
      rx_frame0_q      <= 1'b1;
    end else if (rx_event_s2) begin
      rx_frame0_q <= 1'b0;

      // frame 0 after reset counts as the frame that declared OOF and OOM
      if (rx_frame0_q || rx_oof_next != oof) begin
        rx_lof_persist_q <= {KD_PERSIST_W{1'b0}};
      end else begin
        rx_lof_persist_q <= rx_lof_persist_inc;
        if (rx_lof_persist_inc >= (oof ? cfg_lof_set : cfg_lof_clr)) lof <= oof;
      end

      if (rx_frame0_q || rx_oom_next != oom) begin
        rx_lom_persist_q <= {KD_PERSIST_W{1'b0}};
      end else begin
        rx_lom_persist_q <= rx_lom_persist_inc;
        if (rx_lom_persist_inc >= (oom ? cfg_lom_set : cfg_lom_clr)) lom <= oom;
      end
    end
  end

  // sideband for the word, with the state this frame start leaves behind
  reg [KD_SB_W-1:0] rx_sb;

  always @* begin
    rx_sb                               = rx_sb_s2;
    rx_sb[KD_SB_MFAS_LSB+:KD_SB_MFAS_W] = rx_mf_next;
    rx_sb[KD_SB_INF]                    = ~rx_oof_next;
    rx_sb[KD_SB_INM]                    = ~rx_oom_next;
    rx_sb[KD_SB_BREAK]                  = rx_jump_s2 | rx_mf_realign;
  end

  // descrambler
  kd_frm_scr u_descr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_valid_s2),
      .in_data  (rx_data_s2),
      .in_sb    (rx_sb),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_sb   (out_sb)
  );

endmodule
