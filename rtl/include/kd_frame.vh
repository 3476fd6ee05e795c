// OTU4 frame grid and overhead positions
// Every module includes the whole file and uses a few of its constants.
/* verilator lint_off UNUSEDPARAM */

// word and lane geometry
localparam KD_WORD_BYTES = 40;
localparam KD_WORD_W = 320;
localparam KD_LANES = 20;
localparam KD_LANE_W = 16;
localparam KD_PRBS_ERR_W = 5;
localparam KD_LANE_ID_W = 5;

// frame grid
localparam KD_ROWS = 4;
localparam KD_ROW_BYTES = 4080;
localparam KD_ROW_WORDS = 102;
localparam KD_FRAME_WORDS = 408;
localparam KD_WIDX_W = 9;
localparam KD_RIDX_W = 7;
localparam KD_ROW2_FIRST = 2 * KD_ROW_WORDS;
localparam KD_ROW3_FIRST = 3 * KD_ROW_WORDS;

// multilane distribution
localparam KD_LLM_MOD = 240;
localparam KD_LLM_W = 8;
localparam KD_INC_BYTES = 16;
localparam KD_FRAME_INCS = 1020;
localparam KD_GROUP_WORDS = 8;
localparam KD_LANE_FRAME_WORDS = 408;
localparam KD_LANE_FAS_PERIOD = 8160;

// deskew: per-lane buffer depth and the largest skew absorbed, in lane words
localparam KD_DESKEW_DEPTH = 128;
localparam KD_DESKEW_ADDR_W = 7;
localparam KD_SKEW_MAX = 120;

// frame and multiframe alignment
localparam KD_OOF_ERRORED = 5;
localparam KD_IF_CORRECT = 2;
localparam KD_LOF_FRAMES_DEFAULT = 2568;

// FAS: bytes 0-5 of word 0, 6th byte holds OA2 inside the block and the LLM on the line
localparam [7:0] KD_OA1 = 8'hF6;
localparam [7:0] KD_OA2 = 8'h28;
localparam KD_FAS_BYTES = 6;
localparam KD_FAS_LLM_BYTE = 5;

// row 1 OTU overhead, byte positions in word 0
localparam KD_MFAS_BYTE = 6;
localparam KD_SM_TTI_BYTE = 7;
localparam KD_SM_BIP_BYTE = 8;
localparam KD_SM_STAT_BYTE = 9;
localparam KD_GCC0_BYTE = 10;
localparam KD_OSMC_BYTE = 12;
localparam KD_RES1_BYTE = 13;

// ODU PM in row 3 (word 204)
localparam KD_PM_WORD = 204;
localparam KD_PM_TTI_BYTE = 9;
localparam KD_PM_BIP_BYTE = 10;
localparam KD_PM_STAT_BYTE = 11;

// GCC1 and GCC2 in row 4 columns 1-4 (word 306 bytes 0-3), the key-exchange channel
localparam KD_GCC_WORD = 306;
localparam KD_GCC_BYTES = 4;
localparam KD_GCC_W = 32;
localparam [31:0] KD_GCC_FLAGS = 32'h7E7E_7E7E;

// OPU overhead, columns 15-16 of every row
localparam KD_OPU_OH_BYTE = 14;

// payload and parity, row-relative word positions
localparam KD_PAY_FIRST_WORD = 0;
localparam KD_PAY_FIRST_BYTE = 16;
localparam KD_PAY_LAST_WORD = 95;
localparam KD_PAY_LAST_BYTE = 23;
localparam KD_PAY_ROW_BYTES = 3808;
localparam KD_PAR_FIRST_WORD = 95;
localparam KD_PAR_FIRST_BYTE = 24;
localparam KD_PAR_ROW_BYTES = 256;

// RS(255,239), 16 interleaved codewords per row
localparam KD_RS_N = 255;
localparam KD_RS_K = 239;
localparam KD_RS_PARITY = 16;
localparam KD_RS_CW_PER_ROW = 16;
localparam KD_RS_T = 8;

// ODU maintenance signals in PM STAT (bits 2:0 of the PM byte 3)
localparam [2:0] KD_STAT_NORMAL = 3'b001;
localparam [2:0] KD_STAT_LCK = 3'b101;
localparam [2:0] KD_STAT_OCI = 3'b110;
localparam [2:0] KD_STAT_AIS = 3'b111;
localparam [7:0] KD_LCK_BYTE = 8'h55;
localparam [7:0] KD_OCI_BYTE = 8'h66;
localparam [7:0] KD_AIS_BYTE = 8'hFF;
/* verilator lint_on UNUSEDPARAM */

// word position within its row
// The result is below 128, so the low bits of each difference are enough.
function [KD_RIDX_W-1:0] kd_row_word;
  input [KD_WIDX_W-1:0] frame_widx;
  begin
    if (frame_widx >= KD_ROW3_FIRST) begin
      kd_row_word = frame_widx[KD_RIDX_W-1:0] - KD_ROW3_FIRST[KD_RIDX_W-1:0];
    end else if (frame_widx >= KD_ROW2_FIRST) begin
      kd_row_word = frame_widx[KD_RIDX_W-1:0] - KD_ROW2_FIRST[KD_RIDX_W-1:0];
    end else if (frame_widx >= KD_ROW_WORDS) begin
      kd_row_word = frame_widx[KD_RIDX_W-1:0] - KD_ROW_WORDS[KD_RIDX_W-1:0];
    end else begin
      kd_row_word = frame_widx[KD_RIDX_W-1:0];
    end
  end
endfunction

// Codeword cw_index starts at byte cw_index of an even row word, and eight bytes later or earlier
// in an odd one, whichever stays below 16. From there it takes every sixteenth byte, three or two
// in a word.
function integer kd_cw_first;
  input integer cw_index;
  input integer odd_word;
  begin
    if (odd_word == 0) kd_cw_first = cw_index;
    else if (cw_index >= KD_RS_CW_PER_ROW / 2) kd_cw_first = cw_index - KD_RS_CW_PER_ROW / 2;
    else kd_cw_first = cw_index + KD_RS_CW_PER_ROW / 2;
  end
endfunction

function integer kd_cw_count;
  input integer cw_index;
  input integer odd_word;
  begin
    if ((odd_word == 0) == (cw_index < KD_RS_CW_PER_ROW / 2)) kd_cw_count = 3;
    else kd_cw_count = 2;
  end
endfunction
