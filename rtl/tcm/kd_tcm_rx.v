// Receive stage of the TCM levels. Words pass in two cycles, with the fields of the sunk levels
// replaced by zeros. We hold the bytes of words 0, 102 and 204, and the next word 0 qualifies the
// frame when all four words came in order, in frame and multiframe, lane-aligned and without a
// break, both words 0 with the FAS. The decision goes to the DMti logic a cycle after that word 0,
// and as a frame record with the frame's modes to the levels a cycle later. With the same decision
// the key-exchange channel gets bytes 0-3 of word 306, or a gap when the frame is not qualified or
// one of those bytes sits in an uncorrectable codeword.
module kd_tcm_rx (
    clk,
    rst_n,
    cfg_rx_mode,
    cfg_ais_en,
    cfg_bdi_en,
    cfg_tim_act,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    rx_bip,
    rx_bip_ok,
    rx_mode,
    ais_en,
    bdi_en,
    tim_act,
    dm_word,
    rec_early_valid,
    rec_early_qualified,
    rec_valid,
    rec_qualified,
    rec_mode,
    rec_fields,
    rec_dm,
    rec_bip,
    rec_bip_ok,
    rec_mfas,
    rec_sm_tti,
    rec_pm_tti,
    gcc_rx_en,
    gcc_rx_valid,
    gcc_rx_word,
    gcc_rx_gap
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_tcm.vh"

  localparam FIELD_W = 8 * KD_TCM_FIELD_BYTES;

  input wire clk;
  input wire rst_n;
  input wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_rx_mode;
  input wire [KD_TCM_LEVELS-1:0] cfg_ais_en;
  input wire [KD_TCM_LEVELS-1:0] cfg_bdi_en;
  input wire [KD_TCM_LEVELS-1:0] cfg_tim_act;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  input wire [7:0] rx_bip;
  input wire rx_bip_ok;
  output reg [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] rx_mode;
  output reg [KD_TCM_LEVELS-1:0] ais_en;
  output reg [KD_TCM_LEVELS-1:0] bdi_en;
  output reg [KD_TCM_LEVELS-1:0] tim_act;
  output reg dm_word;
  output wire rec_early_valid;
  output wire rec_early_qualified;
  output reg rec_valid;
  output reg rec_qualified;
  output reg [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] rec_mode;
  output reg [KD_TCM_LEVELS*FIELD_W-1:0] rec_fields;
  output reg [7:0] rec_dm;
  output reg [7:0] rec_bip;
  output reg rec_bip_ok;
  output reg [7:0] rec_mfas;
  output reg [7:0] rec_sm_tti;
  output reg [7:0] rec_pm_tti;
  input wire gcc_rx_en;
  output reg gcc_rx_valid;
  output reg [KD_GCC_W-1:0] gcc_rx_word;
  output reg gcc_rx_gap;

  localparam [1:0] CHAIN_NONE = 2'd0;
  localparam [1:0] CHAIN_WORD0 = 2'd1;
  localparam [1:0] CHAIN_WORD_A = 2'd2;
  localparam [1:0] CHAIN_WORD_B = 2'd3;
  localparam [47:0] FAS = {{3{KD_OA1}}, {3{KD_OA2}}};

  wire [KD_WIDX_W-1:0] widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire word0 = in_valid && (widx == 9'd0);
  wire word_a = in_valid && (widx == KD_TCM_WORD_A[KD_WIDX_W-1:0]);
  wire word_b = in_valid && (widx == KD_TCM_WORD_B[KD_WIDX_W-1:0]);
  wire word_good = in_sb[KD_SB_INF] && in_sb[KD_SB_INM] && in_sb[KD_SB_LALIGN] &&
                   !in_sb[KD_SB_BREAK];
  wire fas_ok = (in_data[KD_WORD_W-1-:48] == FAS);

  // modes and actions, taken at word 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_mode <= {KD_TCM_LEVELS * KD_TCM_MODE_W{1'b0}};
      ais_en  <= {KD_TCM_LEVELS{1'b0}};
      bdi_en  <= {KD_TCM_LEVELS{1'b0}};
      tim_act <= {KD_TCM_LEVELS{1'b0}};
    end else if (word0) begin
      rx_mode <= cfg_rx_mode;
      ais_en  <= cfg_ais_en;
      bdi_en  <= cfg_bdi_en;
      tim_act <= cfg_tim_act;
    end
  end

  // word flags, a cycle after the word
  reg word0_f;
  reg word_a_f;
  reg word_b_f;
  reg good_f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word0_f  <= 1'b0;
      word_a_f <= 1'b0;
      word_b_f <= 1'b0;
      good_f   <= 1'b0;
    end else begin
      word0_f  <= word0;
      word_a_f <= word_a;
      word_b_f <= word_b;
      good_f   <= word_good && (!word0 || fas_ok);
    end
  end

  // qualification: words 0, 102 and 204 and the next word 0, in that order, all good
  reg [1:0] chain_q;
  reg chain_ok_q;
  wire decide = word0_f && (chain_q != CHAIN_NONE);
  wire qualified = decide && (chain_q == CHAIN_WORD_B) && chain_ok_q && good_f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q    <= CHAIN_NONE;
      chain_ok_q <= 1'b0;
    end else if (word0_f) begin
      chain_q    <= CHAIN_WORD0;
      chain_ok_q <= good_f;
    end else if (word_a_f) begin
      chain_q    <= CHAIN_WORD_A;
      chain_ok_q <= chain_ok_q && good_f && (chain_q == CHAIN_WORD0);
    end else if (word_b_f) begin
      chain_q    <= CHAIN_WORD_B;
      chain_ok_q <= chain_ok_q && good_f && (chain_q == CHAIN_WORD_A);
    end
  end

  assign rec_early_valid     = decide;
  assign rec_early_qualified = qualified;

  // key-exchange channel bytes, held like the level fields and handed over at the decision
  wire gcc_word = in_valid && (widx == KD_GCC_WORD[KD_WIDX_W-1:0]);
  wire gcc_bad = |in_sb[KD_SB_BAD_LSB+KD_SB_BAD_W-1-:KD_GCC_BYTES];
  reg gcc_seen_q;
  reg gcc_ok_q;
  reg [KD_GCC_W-1:0] gcc_bytes_q;
  reg gcc_frame_ok_q;
  reg [KD_GCC_W-1:0] gcc_frame_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcc_seen_q     <= 1'b0;
      gcc_ok_q       <= 1'b0;
      gcc_bytes_q    <= {KD_GCC_W{1'b0}};
      gcc_frame_ok_q <= 1'b0;
      gcc_frame_q    <= {KD_GCC_W{1'b0}};
    end else if (word0) begin
      gcc_seen_q     <= 1'b0;
      gcc_frame_ok_q <= gcc_seen_q && gcc_ok_q;
      gcc_frame_q    <= gcc_bytes_q;
    end else if (gcc_word) begin
      gcc_seen_q  <= 1'b1;
      gcc_ok_q    <= word_good && !gcc_bad;
      gcc_bytes_q <= in_data[KD_WORD_W-1-:KD_GCC_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcc_rx_valid <= 1'b0;
      gcc_rx_word  <= {KD_GCC_W{1'b0}};
      gcc_rx_gap   <= 1'b0;
    end else begin
      gcc_rx_valid <= decide && gcc_rx_en;
      if (decide) begin
        gcc_rx_word <= gcc_frame_q;
        gcc_rx_gap  <= !(qualified && gcc_frame_ok_q);
      end
    end
  end

  // byte extraction for the frame under way, handed to the record at the next word 0
  reg [7:0] sm_tti_q;
  reg [7:0] mfas_q;
  reg [7:0] dm_q;
  reg [KD_TCM_LEVELS*FIELD_W-1:0] fields_q;
  reg [7:0] pm_tti_q;
  reg [7:0] bip_q;
  reg bip_ok_q;
  integer level_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_tti_q <= 8'd0;
      mfas_q   <= 8'd0;
      dm_q     <= 8'd0;
      fields_q <= {KD_TCM_LEVELS * FIELD_W{1'b0}};
      pm_tti_q <= 8'd0;
      bip_q    <= 8'd0;
      bip_ok_q <= 1'b0;
    end else begin
      if (word0) begin
        sm_tti_q <= in_data[KD_WORD_W-1-8*KD_SM_TTI_BYTE-:8];
        mfas_q   <= in_sb[KD_SB_MFAS_LSB+:KD_SB_MFAS_W];
      end
      if (word_a) begin
        dm_q <= in_data[KD_WORD_W-1-8*KD_TCM_DM_BYTE-:8];
      end
      if (word_b) begin
        pm_tti_q <= in_data[KD_WORD_W-1-8*KD_PM_TTI_BYTE-:8];
        bip_q    <= rx_bip;
        bip_ok_q <= rx_bip_ok;
      end
      for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
        if ((kd_tcm_word(level_idx) == KD_TCM_WORD_A) ? word_a : word_b) begin
          fields_q[level_idx*FIELD_W+:FIELD_W] <=
              in_data[KD_WORD_W-1-8*kd_tcm_first_byte(level_idx)-:FIELD_W];
        end
      end
    end
  end

  // frame record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid     <= 1'b0;
      rec_qualified <= 1'b0;
      dm_word       <= 1'b0;
    end else begin
      rec_valid     <= decide;
      rec_qualified <= qualified;
      dm_word       <= word_a;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_mode   <= {KD_TCM_LEVELS * KD_TCM_MODE_W{1'b0}};
      rec_fields <= {KD_TCM_LEVELS * FIELD_W{1'b0}};
      rec_dm     <= 8'd0;
      rec_bip    <= 8'd0;
      rec_bip_ok <= 1'b0;
      rec_mfas   <= 8'd0;
      rec_sm_tti <= 8'd0;
      rec_pm_tti <= 8'd0;
    end else if (word0) begin
      rec_mode   <= rx_mode;
      rec_fields <= fields_q;
      rec_dm     <= dm_q;
      rec_bip    <= bip_q;
      rec_bip_ok <= bip_ok_q;
      rec_mfas   <= mfas_q;
      rec_sm_tti <= sm_tti_q;
      rec_pm_tti <= pm_tti_q;
    end
  end

  // stage 1
  reg valid_s1;
  reg [KD_WORD_W-1:0] data_s1;
  reg [KD_SB_W-1:0] sb_s1;
  reg [KD_TCM_LEVELS-1:0] zero_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      data_s1 <= in_data;
      sb_s1   <= in_sb;
      for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
        zero_s1[level_idx] <=
            (rx_mode[level_idx*KD_TCM_MODE_W+:KD_TCM_MODE_W] == KD_TCM_RX_SINK) &&
            ((kd_tcm_word(level_idx) == KD_TCM_WORD_A) ? word_a : word_b);
      end
    end
  end

  // stage 2: sunk fields to zero
  reg [KD_WORD_W-1:0] data_next;

  always @* begin
    data_next = data_s1;
    for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
      if (zero_s1[level_idx]) begin
        data_next[KD_WORD_W-1-8*kd_tcm_first_byte(level_idx)-:FIELD_W] = {FIELD_W{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      out_data <= data_next;
      out_sb   <= sb_s1;
    end
  end

endmodule
