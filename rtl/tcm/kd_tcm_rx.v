// Receive stage of the TCM levels. Words pass in two cycles, with the fields of the sunk levels
// replaced by zeros. On the way we hold the trail trace bytes of word 0 and the TCM bytes of words
// 102 and 204, and decide at word 204 whether the frame qualifies: words 0, 102 and 204 in order,
// in frame and multiframe, lane-aligned and without a break. Each decision is handed on as one
// frame record, and a frame that never reaches word 204 is recorded as unqualified at the next
// word 0.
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
    rec_valid,
    rec_qualified,
    rec_fields,
    rec_dm,
    rec_bip,
    rec_bip_ok,
    rec_mfas,
    rec_sm_tti,
    rec_pm_tti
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
  output reg rec_valid;
  output reg rec_qualified;
  output reg [KD_TCM_LEVELS*FIELD_W-1:0] rec_fields;
  output reg [7:0] rec_dm;
  output reg [7:0] rec_bip;
  output reg rec_bip_ok;
  output reg [7:0] rec_mfas;
  output reg [7:0] rec_sm_tti;
  output reg [7:0] rec_pm_tti;

  localparam [1:0] CHAIN_NONE = 2'd0;
  localparam [1:0] CHAIN_WORD0 = 2'd1;
  localparam [1:0] CHAIN_WORD_A = 2'd2;

  wire [KD_WIDX_W-1:0] widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire word0 = in_valid && (widx == 9'd0);
  wire word_a = in_valid && (widx == KD_TCM_WORD_A[KD_WIDX_W-1:0]);
  wire word_b = in_valid && (widx == KD_TCM_WORD_B[KD_WIDX_W-1:0]);
  wire word_good = in_sb[KD_SB_INF] && in_sb[KD_SB_INM] && in_sb[KD_SB_LALIGN] &&
                   !in_sb[KD_SB_BREAK];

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

  // qualification
  reg [KD_WIDX_W-1:0] widx_q;
  reg [1:0] chain_q;
  reg frame_open_q;
  wire in_order = (widx == widx_q + 9'd1);
  wire decide = word_b || (word0 && frame_open_q);
  wire qualified = word_b && in_order && word_good && (chain_q == CHAIN_WORD_A);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      widx_q       <= KD_FRAME_WORDS[KD_WIDX_W-1:0] - 1'b1;
      chain_q      <= CHAIN_NONE;
      frame_open_q <= 1'b0;
    end else if (in_valid) begin
      widx_q <= widx;
      if (word0) begin
        chain_q      <= word_good ? CHAIN_WORD0 : CHAIN_NONE;
        frame_open_q <= 1'b1;
      end else begin
        if (!in_order || in_sb[KD_SB_BREAK]) begin
          chain_q <= CHAIN_NONE;
        end else if (word_a) begin
          chain_q <= (word_good && (chain_q == CHAIN_WORD0)) ? CHAIN_WORD_A : CHAIN_NONE;
        end
        if (word_b) begin
          frame_open_q <= 1'b0;
        end
      end
    end
  end

  // byte extraction
  reg [7:0] sm_tti_q;
  reg [7:0] mfas_q;
  reg [7:0] dm_q;
  reg [KD_TCM_LEVELS*FIELD_W-1:0] fields_q;
  integer level_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_tti_q <= 8'd0;
      mfas_q   <= 8'd0;
      dm_q     <= 8'd0;
      fields_q <= {KD_TCM_LEVELS * FIELD_W{1'b0}};
    end else begin
      if (word0) begin
        sm_tti_q <= in_data[KD_WORD_W-1-8*KD_SM_TTI_BYTE-:8];
        mfas_q   <= in_sb[KD_SB_MFAS_LSB+:KD_SB_MFAS_W];
      end
      if (word_a) begin
        dm_q <= in_data[KD_WORD_W-1-8*KD_TCM_DM_BYTE-:8];
      end
      for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
        if ((kd_tcm_word(level_idx) == KD_TCM_WORD_A) && word_a) begin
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
      rec_fields <= {KD_TCM_LEVELS * FIELD_W{1'b0}};
      rec_dm     <= 8'd0;
      rec_bip    <= 8'd0;
      rec_bip_ok <= 1'b0;
      rec_mfas   <= 8'd0;
      rec_sm_tti <= 8'd0;
      rec_pm_tti <= 8'd0;
    end else if (decide) begin
      rec_fields <= fields_q;
      rec_dm     <= dm_q;
      rec_bip    <= rx_bip;
      rec_bip_ok <= rx_bip_ok;
      rec_mfas   <= mfas_q;
      rec_sm_tti <= sm_tti_q;
      rec_pm_tti <= in_data[KD_WORD_W-1-8*KD_PM_TTI_BYTE-:8];
      for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
        if (kd_tcm_word(level_idx) == KD_TCM_WORD_B) begin
          rec_fields[level_idx*FIELD_W+:FIELD_W] <=
              in_data[KD_WORD_W-1-8*kd_tcm_first_byte(level_idx)-:FIELD_W];
        end
      end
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
