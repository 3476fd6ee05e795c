// Key-exchange channel: register window, wire format, slots and jobs
// Every module that includes it gets its own copy, so there is no include guard.
/* verilator lint_off UNUSEDPARAM */

// register window, offsets from KD_REG_KEX_BASE
localparam KD_KEX_ADDR_W = 8;
localparam [7:0] KD_KEX_CTRL = 8'h00;
localparam [7:0] KD_KEX_TX_ID = 8'h04;
localparam [7:0] KD_KEX_RX_ID = 8'h08;
localparam [7:0] KD_KEX_CMD = 8'h0C;
localparam [7:0] KD_KEX_SEND = 8'h10;
localparam [7:0] KD_KEX_TX_DATA = 8'h14;
localparam [7:0] KD_KEX_RX_DATA = 8'h18;
localparam [7:0] KD_KEX_STATUS = 8'h1C;
localparam [7:0] KD_KEX_RX_INFO = 8'h20;
localparam [7:0] KD_KEX_RX_SEQ_LO = 8'h24;
localparam [7:0] KD_KEX_RX_SEQ_HI = 8'h28;
localparam [7:0] KD_KEX_TX_SEQ_LO = 8'h2C;
localparam [7:0] KD_KEX_TX_SEQ_HI = 8'h30;
localparam [7:0] KD_KEX_RX_FLOOR_LO = 8'h34;
localparam [7:0] KD_KEX_RX_FLOOR_HI = 8'h38;
localparam [7:0] KD_KEX_SLOTS = 8'h3C;
localparam [7:0] KD_KEX_ALARM = 8'h40;
localparam [7:0] KD_KEX_IRQ_EN = 8'h44;
localparam [7:0] KD_KEX_CNT_BASE = 8'h80;

// KEX_CTRL fields
localparam KD_KEX_CTRL_TX_EN = 0;
localparam KD_KEX_CTRL_RX_EN = 1;
localparam [31:0] KD_KEX_CTRL_MASK = 32'h0000_0003;

// KEX_CMD fields
localparam KD_KEX_CMD_RELEASE = 0;
localparam KD_KEX_CMD_ZEROIZE = 1;

// KEX_SEND fields
localparam KD_KEX_SEND_LEN = 0;
localparam KD_KEX_SEND_LEN_W = 9;
localparam KD_KEX_SEND_TYPE = 16;

// KEX_STATUS fields
localparam KD_KEX_ST_FILL = 0;
localparam KD_KEX_ST_FILL_SLOT = 1;
localparam KD_KEX_ST_TX_QUEUED = 4;
localparam KD_KEX_ST_RX_READY = 8;
localparam KD_KEX_ST_RX_COUNT = 9;
localparam KD_KEX_ST_RX_DAMAGED = 12;
localparam KD_KEX_ST_TX_KEY_VALID = 13;
localparam KD_KEX_ST_RX_KEY_VALID = 14;
localparam KD_KEX_ST_TX_KEY_BUSY = 15;
localparam KD_KEX_ST_RX_KEY_BUSY = 16;
localparam KD_KEX_ST_ZEROIZE_BUSY = 17;
localparam KD_KEX_ST_ENGINE_BUSY = 18;
localparam KD_KEX_ST_TX_ON_WIRE = 19;
localparam KD_KEX_ST_LINE_READY = 20;
localparam KD_KEX_ST_TX_QUEUED_W = 4;
localparam KD_KEX_ST_RX_COUNT_W = 3;

// KEX_SLOTS fields, one state field per slot
localparam KD_KEX_SLOTS_TX = 0;
localparam KD_KEX_SLOTS_RX = 16;

// KEX_RX_INFO fields
localparam KD_KEX_INFO_LEN = 0;
localparam KD_KEX_INFO_TYPE = 16;
localparam KD_KEX_INFO_VALID = 31;

// KEX_ALARM and KEX_IRQ_EN bits
localparam KD_KEX_AL_RX_MSG = 0;
localparam KD_KEX_AL_TX_FREED = 1;
localparam KD_KEX_AL_DROP_FCS = 2;
localparam KD_KEX_AL_DROP_LEN = 3;
localparam KD_KEX_AL_DROP_REPLAY = 4;
localparam KD_KEX_AL_DROP_TAG = 5;
localparam KD_KEX_AL_DROP_OVERRUN = 6;
localparam KD_KEX_AL_DROP_ABORT = 7;
localparam KD_KEX_AL_DROP_ECC = 8;
localparam KD_KEX_AL_DROP_KEY = 9;
localparam KD_KEX_AL_UNDERRUN = 10;
localparam KD_KEX_AL_ECC_SINGLE = 11;
localparam KD_KEX_AL_ECC_DOUBLE = 12;
localparam KD_KEX_AL_REFUSED = 13;
localparam KD_KEX_AL_TX_LOST = 14;
localparam KD_KEX_AL_W = 15;

// counters, offset = KD_KEX_CNT_BASE + 4 * index, read from the snapshot bank
localparam KD_KEX_CNT_TX_SENT = 0;
localparam KD_KEX_CNT_RX_ACCEPTED = 1;
localparam KD_KEX_CNT_DROP_FCS = 2;
localparam KD_KEX_CNT_DROP_LEN = 3;
localparam KD_KEX_CNT_DROP_REPLAY = 4;
localparam KD_KEX_CNT_DROP_TAG = 5;
localparam KD_KEX_CNT_DROP_OVERRUN = 6;
localparam KD_KEX_CNT_DROP_ABORT = 7;
localparam KD_KEX_CNT_RX_DROP_ECC = 8;
localparam KD_KEX_CNT_RX_DROP_KEY = 9;
localparam KD_KEX_CNT_TX_DROP_ECC = 10;
localparam KD_KEX_CNT_TX_LOST = 11;
localparam KD_KEX_CNT_UNDERRUN = 12;
localparam KD_KEX_CNT_ECC_CORR = 13;
localparam KD_KEX_CNT_ECC_UNCORR = 14;
localparam KD_KEX_CNT_REFUSED = 15;
localparam KD_KEX_CNT_NUM = 16;
localparam KD_KEX_CNT_W = 32;
localparam KD_KEX_INC_W = 3;

// slot states, transmit
localparam KD_KEX_SLOTS_N = 4;
localparam KD_KEX_SLOT_W = 2;
localparam KD_KEX_STATE_W = 3;
localparam [2:0] KD_KEX_TX_FREE = 3'd0;
localparam [2:0] KD_KEX_TX_FILL = 3'd1;
localparam [2:0] KD_KEX_TX_QUEUED = 3'd2;
localparam [2:0] KD_KEX_TX_READY = 3'd3;
localparam [2:0] KD_KEX_TX_WIRE = 3'd4;

// slot states, receive
localparam [2:0] KD_KEX_RX_FREE = 3'd0;
localparam [2:0] KD_KEX_RX_STORE = 3'd1;
localparam [2:0] KD_KEX_RX_QUEUED = 3'd2;
localparam [2:0] KD_KEX_RX_READY = 3'd3;
localparam [2:0] KD_KEX_RX_READ = 3'd4;

// slot RAM: four slots of 64 rows, a row is four payload bytes as two (22,16) words
localparam KD_KEX_ROWS = 256;
localparam KD_KEX_ROW_W = 8;
localparam KD_KEX_SLOT_ROWS = 64;
localparam KD_KEX_WORD_W = 6;
localparam KD_KEX_DATA_W = 32;
localparam KD_KEX_HALF_W = 16;
localparam KD_KEX_CHECK_W = 6;
localparam KD_KEX_CODE_W = 44;

// messages and wire format
localparam KD_KEX_MAX_LEN = 256;
localparam KD_KEX_LEN_W = 9;
localparam KD_KEX_HDR_BYTES = 12;
localparam KD_KEX_TAG_BYTES = 16;
localparam KD_KEX_FCS_BYTES = 4;
localparam KD_KEX_SEQ_W = 64;
localparam KD_KEX_ID_W = 32;
localparam KD_KEX_KEY_W = 256;
localparam KD_KEX_BLK_W = 128;
localparam [7:0] KD_KEX_FLAG = 8'h7E;
localparam [7:0] KD_KEX_ESC = 8'h7D;
localparam [7:0] KD_KEX_ESC_XOR = 8'h20;
localparam [31:0] KD_KEX_FCS_INIT = 32'hFFFF_FFFF;
localparam [31:0] KD_KEX_FCS_POLY = 32'hEDB8_8320;
localparam [31:0] KD_KEX_FCS_GOOD = 32'hDEBB_20E3;
localparam [31:0] KD_KEX_IDLE_WORD = 32'h7E7E_7E7E;

// engine jobs
localparam KD_KEX_JOB_W = 2;
localparam [1:0] KD_KEX_JOB_TX = 2'd0;
localparam [1:0] KD_KEX_JOB_RX = 2'd1;
localparam [1:0] KD_KEX_JOB_HKEY = 2'd2;
localparam KD_KEX_RES_W = 2;
localparam [1:0] KD_KEX_RES_OK = 2'd0;
localparam [1:0] KD_KEX_RES_TAG = 2'd1;
localparam [1:0] KD_KEX_RES_ECC = 2'd2;
localparam [1:0] KD_KEX_RES_REPLAY = 2'd3;
localparam KD_KEX_QUEUE = 10;
localparam KD_KEX_ENTRY_W = 5;
/* verilator lint_on UNUSEDPARAM */
