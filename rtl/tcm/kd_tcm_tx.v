// Transmit stage of the TCM levels. The first cycle decodes the word and prepares the field of
// every level, the second writes the fields of the sourced levels, the DMti bits that are not
// passed, and the SM TTI byte. The trail trace bytes of a frame are taken at its word 0 when
// their MFAS matches the frame's, otherwise the frame carries zeros. While the key-exchange channel
// sends, bytes 0-3 of word 306 take the next channel word, or four flags when none is buffered.
module kd_tcm_tx (
    clk,
    rst_n,
    cfg_tx_mode,
    cfg_dm_mode,
    inj_tcm_bip,
    in_valid,
    in_data,
    in_sb,
    out_valid,
    out_data,
    out_sb,
    tx_bip,
    tti_valid,
    tti_mfas,
    tti_bytes,
    bei_back,
    bdi_back,
    dm_loop,
    dm_send,
    dm_mode,
    dm_word,
    gcc_tx_en,
    gcc_tx_word,
    gcc_tx_avail,
    gcc_tx_pop
);

  `include "kd_frame.vh"
  `include "kd_word.vh"
  `include "kd_tcm.vh"

  input wire clk;
  input wire rst_n;
  input wire [KD_TCM_LEVELS-1:0] cfg_tx_mode;
  input wire [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] cfg_dm_mode;
  input wire [KD_TCM_LEVELS-1:0] inj_tcm_bip;
  input wire in_valid;
  input wire [KD_WORD_W-1:0] in_data;
  input wire [KD_SB_W-1:0] in_sb;
  output reg out_valid;
  output reg [KD_WORD_W-1:0] out_data;
  output reg [KD_SB_W-1:0] out_sb;
  input wire [7:0] tx_bip;
  input wire tti_valid;
  input wire [7:0] tti_mfas;
  input wire [KD_TTI_TX_LAYERS*8-1:0] tti_bytes;
  input wire [KD_TCM_LEVELS*KD_TCM_BEI_W-1:0] bei_back;
  input wire [KD_TCM_LEVELS-1:0] bdi_back;
  input wire [KD_TCM_LEVELS-1:0] dm_loop;
  input wire [KD_TCM_LEVELS-1:0] dm_send;
  output reg [KD_TCM_LEVELS*KD_TCM_MODE_W-1:0] dm_mode;
  output reg dm_word;
  input wire gcc_tx_en;
  input wire [KD_GCC_W-1:0] gcc_tx_word;
  input wire gcc_tx_avail;
  output wire gcc_tx_pop;

  localparam TTI_W = KD_TTI_TX_LAYERS * 8;
  localparam FIELD_W = 8 * KD_TCM_FIELD_BYTES;

  wire [KD_WIDX_W-1:0] widx = in_sb[KD_SB_WIDX_LSB+:KD_SB_WIDX_W];
  wire [KD_SB_MFAS_W-1:0] mfas = in_sb[KD_SB_MFAS_LSB+:KD_SB_MFAS_W];
  wire word0 = in_valid && (widx == 9'd0);
  wire word_a = in_valid && (widx == KD_TCM_WORD_A[KD_WIDX_W-1:0]);
  wire word_b = in_valid && (widx == KD_TCM_WORD_B[KD_WIDX_W-1:0]);

  // key-exchange channel word
  assign gcc_tx_pop = in_valid && (widx == KD_GCC_WORD[KD_WIDX_W-1:0]) && gcc_tx_en;
  wire [KD_GCC_W-1:0] gcc_next = gcc_tx_avail ? gcc_tx_word : KD_GCC_FLAGS;

  // trail trace bytes, held until the word 0 of their frame
  reg tti_next_ok_q;
  reg [7:0] tti_next_mfas_q;
  reg [TTI_W-1:0] tti_next_q;
  reg [TTI_W-1:0] tti_frame_q;
  wire tti_match = tti_next_ok_q && (tti_next_mfas_q == mfas);
  wire [TTI_W-1:0] tti_frame = tti_match ? tti_next_q : {TTI_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_next_ok_q <= 1'b0;
    end else if (tti_valid) begin
      tti_next_ok_q <= 1'b1;
    end else if (word0) begin
      tti_next_ok_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_next_mfas_q <= 8'd0;
      tti_next_q      <= {TTI_W{1'b0}};
      tti_frame_q     <= {TTI_W{1'b0}};
    end else begin
      if (tti_valid) begin
        tti_next_mfas_q <= tti_mfas;
        tti_next_q      <= tti_bytes;
      end
      if (word0) begin
        tti_frame_q <= tti_frame;
      end
    end
  end

  // modes, taken at word 0
  reg [KD_TCM_LEVELS-1:0] source_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q <= {KD_TCM_LEVELS{1'b0}};
      dm_mode  <= {KD_TCM_LEVELS * KD_TCM_MODE_W{1'b0}};
    end else if (word0) begin
      source_q <= cfg_tx_mode;
      dm_mode  <= cfg_dm_mode;
    end
  end

  // per-level BIP-8 insertion, held for the level's next sourced word
  reg [KD_TCM_LEVELS-1:0] inj_pending_q;
  reg [KD_TCM_LEVELS-1:0] inj_now;
  reg [KD_TCM_LEVELS-1:0] level_word;
  integer level_idx;

  always @* begin
    for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
      inj_now[level_idx] = inj_pending_q[level_idx] || inj_tcm_bip[level_idx];
      level_word[level_idx] = (kd_tcm_word(level_idx) == KD_TCM_WORD_A) ? word_a : word_b;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_pending_q <= {KD_TCM_LEVELS{1'b0}};
    end else begin
      inj_pending_q <= inj_now & ~(level_word & source_q);
    end
  end

  // IAE in the 16 STAT bytes of each level after a break starts
  // A break starts at a flagged word after an unflagged one, and at the first word after reset. A
  // level's STAT byte in the start word itself still belongs to what came before.
  reg first_word_q;
  reg break_prev_q;
  reg [KD_TCM_IAE_W-1:0] iae_left_q[0:KD_TCM_LEVELS-1];
  wire break_start = in_valid && ((in_sb[KD_SB_BREAK] && !break_prev_q) || first_word_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_word_q <= 1'b1;
      break_prev_q <= 1'b0;
    end else if (in_valid) begin
      first_word_q <= 1'b0;
      break_prev_q <= in_sb[KD_SB_BREAK];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
        iae_left_q[level_idx] <= {KD_TCM_IAE_W{1'b0}};
      end
    end else begin
      for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
        if (break_start) begin
          iae_left_q[level_idx] <= KD_TCM_IAE_FRAMES[KD_TCM_IAE_W-1:0];
        end else if (level_word[level_idx] && (iae_left_q[level_idx] != {KD_TCM_IAE_W{1'b0}})) begin
          iae_left_q[level_idx] <= iae_left_q[level_idx] - 1'b1;
        end
      end
    end
  end

  // fields of the levels and the DMti bits
  reg [KD_TCM_LEVELS*FIELD_W-1:0] field_next;
  reg [KD_TCM_LEVELS-1:0] dm_insert;
  reg [KD_TCM_LEVELS-1:0] dm_bit;

  always @* begin
    for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
      field_next[level_idx*FIELD_W+:FIELD_W] = {
        tti_frame_q[TTI_W-16-8*level_idx+:8],
        tx_bip ^ {8{inj_now[level_idx]}},
        bei_back[level_idx*KD_TCM_BEI_W+:KD_TCM_BEI_W],
        bdi_back[level_idx],
        (iae_left_q[level_idx] != {KD_TCM_IAE_W{1'b0}}) ? KD_TCM_STAT_IAE : KD_STAT_NORMAL
      };
      case (dm_mode[level_idx*KD_TCM_MODE_W+:KD_TCM_MODE_W])
        KD_TCM_DM_LOOPBACK: begin
          dm_insert[level_idx] = 1'b1;
          dm_bit[level_idx] = dm_loop[level_idx];
        end
        KD_TCM_DM_ORIGINATE: begin
          dm_insert[level_idx] = 1'b1;
          dm_bit[level_idx] = dm_send[level_idx];
        end
        default: begin
          dm_insert[level_idx] = 1'b0;
          dm_bit[level_idx] = 1'b0;
        end
      endcase
    end
  end

  // stage 1
  reg valid_s1;
  reg [KD_WORD_W-1:0] data_s1;
  reg [KD_SB_W-1:0] sb_s1;
  reg word0_s1;
  reg word_a_s1;
  reg word_b_s1;
  reg [7:0] sm_tti_s1;
  reg [KD_TCM_LEVELS*FIELD_W-1:0] field_s1;
  reg [KD_TCM_LEVELS-1:0] source_s1;
  reg [KD_TCM_LEVELS-1:0] dm_insert_s1;
  reg [KD_TCM_LEVELS-1:0] dm_bit_s1;
  reg gcc_s1;
  reg [KD_GCC_W-1:0] gcc_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      dm_word  <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      dm_word  <= word_a;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      data_s1      <= in_data;
      sb_s1        <= in_sb;
      word0_s1     <= word0;
      word_a_s1    <= word_a;
      word_b_s1    <= word_b;
      sm_tti_s1    <= tti_frame[TTI_W-1-:8];
      field_s1     <= field_next;
      source_s1    <= source_q;
      dm_insert_s1 <= dm_insert;
      dm_bit_s1    <= dm_bit;
      gcc_s1       <= gcc_tx_pop;
      gcc_word_s1  <= gcc_next;
    end
  end

  // stage 2: insertion
  reg [KD_WORD_W-1:0] data_next;

  always @* begin
    data_next = data_s1;
    if (word0_s1) begin
      data_next[KD_WORD_W-1-8*KD_SM_TTI_BYTE-:8] = sm_tti_s1;
    end
    if (gcc_s1) begin
      data_next[KD_WORD_W-1-:KD_GCC_W] = gcc_word_s1;
    end
    for (level_idx = 0; level_idx < KD_TCM_LEVELS; level_idx = level_idx + 1) begin
      if (source_s1[level_idx] && ((kd_tcm_word(
              level_idx
          ) == KD_TCM_WORD_A) ? word_a_s1 : word_b_s1)) begin
        data_next[KD_WORD_W-1-8*kd_tcm_first_byte(level_idx)-:FIELD_W] =
            field_s1[level_idx*FIELD_W+:FIELD_W];
      end
      if (word_a_s1 && dm_insert_s1[level_idx]) begin
        data_next[KD_WORD_W-1-8*KD_TCM_DM_BYTE-7+kd_tcm_dm_bit(level_idx)] = dm_bit_s1[level_idx];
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
