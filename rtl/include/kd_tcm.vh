// Tandem connection monitoring: field positions, codes and widths
// Every module includes the whole file and uses a few of its constants.
/* verilator lint_off UNUSEDPARAM */

// levels, numbered 1-6 in the documents and 0-5 in vectors (bit 0 = TCM1)
localparam KD_TCM_LEVELS = 6;
localparam KD_TCM_LEVEL_W = 3;
localparam KD_TCM_MODE_W = 2;

// configuration codes
localparam KD_TCM_TX_TRANSPARENT = 1'b0;
localparam KD_TCM_TX_SOURCE = 1'b1;
localparam [1:0] KD_TCM_RX_TRANSPARENT = 2'd0;
localparam [1:0] KD_TCM_RX_MONITOR = 2'd1;
localparam [1:0] KD_TCM_RX_SINK = 2'd2;
localparam [1:0] KD_TCM_DM_PASS = 2'd0;
localparam [1:0] KD_TCM_DM_LOOPBACK = 2'd1;
localparam [1:0] KD_TCM_DM_ORIGINATE = 2'd2;

// frame positions: TCM6-4 and PM&TCM in row 2, TCM3-1 and PM TTI in row 3
localparam KD_TCM_WORD_A = 102;
localparam KD_TCM_WORD_B = 204;
localparam KD_TCM_DM_BYTE = 2;
localparam KD_TCM_ACT_BYTE = 3;
localparam KD_TCM_FIELD_BYTES = 3;
localparam KD_TCM_TTI_OFFSET = 0;
localparam KD_TCM_BIP_OFFSET = 1;
localparam KD_TCM_STAT_OFFSET = 2;

// first byte of the TCM1-TCM6 fields within their word
localparam KD_TCM1_BYTE = 6;
localparam KD_TCM2_BYTE = 3;
localparam KD_TCM3_BYTE = 0;
localparam KD_TCM4_BYTE = 10;
localparam KD_TCM5_BYTE = 7;
localparam KD_TCM6_BYTE = 4;

// third byte of a field: BEI/BIAE in 7:4, BDI in 3, STAT in 2:0
localparam KD_TCM_BEI_LSB = 4;
localparam KD_TCM_BEI_W = 4;
localparam KD_TCM_BDI_BIT = 3;
localparam KD_TCM_STAT_W = 3;
localparam [3:0] KD_TCM_BIAE = 4'b1011;

// STAT codes, besides KD_STAT_NORMAL, LCK, OCI and AIS of kd_frame.vh
localparam [2:0] KD_TCM_STAT_LTC = 3'b000;
localparam [2:0] KD_TCM_STAT_IAE = 3'b010;

// persistence, in qualified frames, and IAE after a transmit break, in frames
localparam KD_TCM_STAT_FRAMES = 3;
localparam KD_TCM_BIAE_FRAMES = 3;
localparam KD_TCM_BDI_FRAMES = 5;
localparam KD_TCM_DM_FRAMES = 3;
localparam KD_TCM_IAE_FRAMES = 16;
localparam KD_TCM_IAE_W = 5;

// delay measurement count and its limit, in frames
localparam KD_TCM_DM_W = 16;
localparam [15:0] KD_TCM_DM_LIMIT = 16'hFFFF;

// fixed delay of the in-line stages, in cycles
localparam KD_TCM_TX_DELAY = 2;
localparam KD_TCM_RX_DELAY = 2;

// trail trace layers: SM, PM, TCM1-6 on receive, the same without PM on transmit, SM in the top
// byte of the byte vectors
localparam KD_TTI_RX_LAYERS = 8;
localparam KD_TTI_TX_LAYERS = 7;
localparam KD_TTI_LAYER_SM = 0;
localparam KD_TTI_LAYER_PM = 1;
localparam KD_TTI_LAYER_TCM1 = 2;
/* verilator lint_on UNUSEDPARAM */

// first byte of the field of level index 0-5 (TCM1-TCM6)
function integer kd_tcm_first_byte;
  input integer level_idx;
  begin
    case (level_idx)
      0: kd_tcm_first_byte = KD_TCM1_BYTE;
      1: kd_tcm_first_byte = KD_TCM2_BYTE;
      2: kd_tcm_first_byte = KD_TCM3_BYTE;
      3: kd_tcm_first_byte = KD_TCM4_BYTE;
      4: kd_tcm_first_byte = KD_TCM5_BYTE;
      default: kd_tcm_first_byte = KD_TCM6_BYTE;
    endcase
  end
endfunction

// word of the field of level index 0-5
function integer kd_tcm_word;
  input integer level_idx;
  begin
    kd_tcm_word = (level_idx >= 3) ? KD_TCM_WORD_A : KD_TCM_WORD_B;
  end
endfunction

// bit of the PM&TCM byte that carries DMti of level index 0-5 (DMt1 is the most significant)
function integer kd_tcm_dm_bit;
  input integer level_idx;
  begin
    kd_tcm_dm_bit = 7 - level_idx;
  end
endfunction
