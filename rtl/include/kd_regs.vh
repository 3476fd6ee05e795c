// register map: offsets, reset values and fields
// Every module that includes it gets its own copy, so there is no include guard.
/* verilator lint_off UNUSEDPARAM */

// offsets
localparam [11:0] KD_REG_ID = 12'h000;
localparam [11:0] KD_REG_VERSION = 12'h004;
localparam [11:0] KD_REG_CTRL = 12'h010;
localparam [11:0] KD_REG_LOF_THR = 12'h014;
localparam [11:0] KD_REG_LOM_THR = 12'h018;
localparam [11:0] KD_REG_MISMATCH_LIMIT = 12'h01C;
localparam [11:0] KD_REG_TX_AID = 12'h020;
localparam [11:0] KD_REG_RX_AID = 12'h024;
localparam [11:0] KD_REG_CMD = 12'h030;
localparam [11:0] KD_REG_INJECT = 12'h034;
localparam [11:0] KD_REG_KEY_BASE = 12'h040;
localparam [11:0] KD_REG_LOAD_CTR_LO = 12'h060;
localparam [11:0] KD_REG_LOAD_CTR_HI = 12'h064;
localparam [11:0] KD_REG_STATUS = 12'h070;
localparam [11:0] KD_REG_LANE_LOCK = 12'h074;
localparam [11:0] KD_REG_ALARM = 12'h080;
localparam [11:0] KD_REG_IRQ_EN = 12'h084;

// tandem connections and trail trace
localparam [11:0] KD_REG_TCM_CTRL_BASE = 12'h200;
localparam [11:0] KD_REG_SM_TTI_CTRL = 12'h218;
localparam [11:0] KD_REG_PM_TTI_CTRL = 12'h21C;
localparam [11:0] KD_REG_TTI_ADDR = 12'h220;
localparam [11:0] KD_REG_TTI_WDATA = 12'h224;
localparam [11:0] KD_REG_TTI_RDATA = 12'h228;
localparam [11:0] KD_REG_TTI_STATUS = 12'h22C;
localparam [11:0] KD_REG_TCM_STATUS_BASE = 12'h230;
localparam [11:0] KD_REG_DM_RESULT_BASE = 12'h250;
localparam [11:0] KD_REG_TTI_ALARM = 12'h270;
localparam [11:0] KD_REG_TTI_IRQ_EN = 12'h274;
localparam [11:0] KD_REG_TCM_IRQ_EN = 12'h278;
localparam [11:0] KD_REG_TCM_ALARM_BASE = 12'h280;

// key-exchange channel window, decoded in kd_mgt and served by kd_kex
localparam [11:0] KD_REG_KEX_BASE = 12'h400;
localparam [11:0] KD_REG_KEX_LAST = 12'h4FC;

// snapshot bank: event counters, PRBS counters, 64-bit values
localparam [11:0] KD_REG_CNT_BASE = 12'h100;
localparam [11:0] KD_REG_PRBS_BASE = 12'h180;
localparam [11:0] KD_REG_VAL_BASE = 12'h1E0;
localparam [11:0] KD_REG_TCM_CNT_BASE = 12'h300;

// fixed and reset values
localparam [31:0] KD_ID_VALUE = 32'h4B44_4F54;
localparam [31:0] KD_VERSION_VALUE = 32'h0001_0002;
localparam [31:0] KD_CTRL_RESET = 32'h0000_0004;
localparam [31:0] KD_THR_RESET = 32'h0A08_0A08;
localparam [31:0] KD_MISMATCH_RESET = 32'h0000_0003;

// CTRL fields
localparam KD_CTRL_SECURE = 0;
localparam KD_CTRL_AIS_ON_FAIL = 1;
localparam KD_CTRL_FEC_CORR_EN = 2;
localparam KD_CTRL_PRBS_GEN_EN = 3;
localparam KD_CTRL_PRBS_CHK_EN = 4;
localparam KD_CTRL_LPBK_NE = 5;
localparam KD_CTRL_LPBK_FE = 6;
localparam KD_CTRL_TX_SLOT = 8;
localparam [31:0] KD_CTRL_MASK = 32'h0000_017F;

// CMD fields
localparam KD_CMD_SNAPSHOT = 0;
localparam KD_CMD_SNAPSHOT_CLEAR = 1;
localparam KD_CMD_KEY_LOAD = 2;
localparam KD_CMD_ZEROIZE = 3;
localparam KD_CMD_TTI_WRITE = 4;
localparam KD_CMD_TTI_READ = 5;
localparam KD_CMD_TTI_VALIDATE = 6;
localparam KD_CMD_TTI_INVALIDATE = 7;
localparam KD_CMD_KEY_DIR = 8;
localparam KD_CMD_KEY_SLOT = 9;
localparam KD_CMD_DM_START = 10;
localparam KD_CMD_DM_LEVEL = 12;
localparam KD_CMD_DM_LEVEL_W = 3;
localparam KD_CMD_KEY_CHAN = 11;

// INJECT fields
localparam KD_INJ_SM_BIP = 0;
localparam KD_INJ_FEC_SYM = 1;
localparam KD_INJ_TAG = 2;
localparam KD_INJ_LRX_ECC_SINGLE = 3;
localparam KD_INJ_LRX_ECC_DOUBLE = 4;
localparam KD_INJ_FDEC_ECC_SINGLE = 5;
localparam KD_INJ_FDEC_ECC_DOUBLE = 6;
localparam KD_INJ_STX_ECC_SINGLE = 7;
localparam KD_INJ_STX_ECC_DOUBLE = 8;
localparam KD_INJ_SRX_ECC_SINGLE = 9;
localparam KD_INJ_SRX_ECC_DOUBLE = 10;
localparam KD_INJ_TTI_ECC_SINGLE = 11;
localparam KD_INJ_TTI_ECC_DOUBLE = 12;
localparam KD_INJ_TCM_BIP = 13;
localparam KD_INJ_W = 19;
localparam KD_INJ_KEX_TAG = 19;
localparam KD_INJ_KEX_TX_ECC_SINGLE = 20;
localparam KD_INJ_KEX_TX_ECC_DOUBLE = 21;
localparam KD_INJ_KEX_RX_ECC_SINGLE = 22;
localparam KD_INJ_KEX_RX_ECC_DOUBLE = 23;
localparam KD_INJ_KEX_W = 5;

// STATUS fields
localparam KD_ST_LANE_ALIGN = 0;
localparam KD_ST_OOF = 1;
localparam KD_ST_LOF = 2;
localparam KD_ST_OOM = 3;
localparam KD_ST_LOM = 4;
localparam KD_ST_AIS = 5;
localparam KD_ST_LCK = 6;
localparam KD_ST_OCI = 7;
localparam KD_ST_SM_BDI = 8;
localparam KD_ST_PM_BDI = 9;
localparam KD_ST_TX_SLOT_ACTIVE = 10;
localparam KD_ST_RX_SLOT_ACTIVE = 11;
localparam KD_ST_TX_SLOT_READY = 12;
localparam KD_ST_RX_SLOT_READY = 14;
localparam KD_ST_RX_STATE = 16;
localparam KD_ST_TX_KEY_BUSY = 18;
localparam KD_ST_RX_KEY_BUSY = 19;
localparam KD_ST_CMD_BUSY = 20;
localparam KD_ST_CFG_BUSY = 21;
localparam KD_ST_DP_READY = 22;
localparam KD_ST_TX_SLOT_DRAIN = 23;
localparam KD_ST_KEY_STAGED = 24;
localparam KD_ST_DP_W = 20;

// ALARM and IRQ_EN bits
localparam KD_AL_LANE_ALIGN_LOSS = 0;
localparam KD_AL_OOF = 1;
localparam KD_AL_LOF = 2;
localparam KD_AL_OOM = 3;
localparam KD_AL_LOM = 4;
localparam KD_AL_AIS = 5;
localparam KD_AL_LCK = 6;
localparam KD_AL_OCI = 7;
localparam KD_AL_SM_BDI = 8;
localparam KD_AL_PM_BDI = 9;
localparam KD_AL_SKEW_ERR = 10;
localparam KD_AL_LANE_SLIP = 11;
localparam KD_AL_FAS_ERR = 12;
localparam KD_AL_SOF_ERR = 13;
localparam KD_AL_MFAS_ERR = 14;
localparam KD_AL_VERD_MISMATCH = 15;
localparam KD_AL_VERD_REPLAY = 16;
localparam KD_AL_VERD_NOKEY = 17;
localparam KD_AL_VERD_LOST = 18;
localparam KD_AL_TX_BREAK = 19;
localparam KD_AL_LRX_ECC_SINGLE = 20;
localparam KD_AL_LRX_ECC_DOUBLE = 21;
localparam KD_AL_FDEC_ECC_SINGLE = 22;
localparam KD_AL_FDEC_ECC_DOUBLE = 23;
localparam KD_AL_STX_ECC_SINGLE = 24;
localparam KD_AL_STX_ECC_DOUBLE = 25;
localparam KD_AL_SRX_ECC_SINGLE = 26;
localparam KD_AL_SRX_ECC_DOUBLE = 27;
localparam KD_AL_TCM = 28;
localparam KD_AL_DEFECTS = 10;
localparam KD_AL_EVENTS = 18;
localparam KD_AL_W = 28;
localparam KD_IRQ_EN_W = 29;

// tandem connection levels and trail trace layers (0 SM, 1 PM, 2 to 7 TCM1 to TCM6)
localparam KD_MGT_LEVELS = 6;
localparam KD_MGT_LAYERS = 8;
localparam KD_MGT_TX_LAYERS = 7;

// TCM_CTRLk, SM_TTI_CTRL and PM_TTI_CTRL fields
localparam KD_TCM_CTRL_TX_MODE = 0;
localparam KD_TCM_CTRL_RX_MODE = 1;
localparam KD_TCM_CTRL_DM_MODE = 4;
localparam KD_TCM_CTRL_AIS_EN = 8;
localparam KD_TCM_CTRL_BDI_EN = 9;
localparam KD_TCM_CTRL_TIM_ACT = 10;
localparam KD_TCM_CTRL_TIM_MODE = 12;
localparam KD_TCM_CTRL_W = 14;
localparam [31:0] KD_TCM_CTRL_MASK = 32'h0000_3737;
localparam [31:0] KD_TTI_CTRL_MASK = 32'h0000_3400;
localparam [1:0] KD_TCM_CTRL_DM_ORIGINATE = 2'd2;

// TTI_ADDR, TTI_WDATA and TTI_RDATA fields
localparam KD_TTI_ADDR_BYTE = 0;
localparam KD_TTI_ADDR_LAYER = 8;
localparam KD_TTI_ADDR_TABLE = 12;
localparam [31:0] KD_TTI_ADDR_MASK = 32'h0000_373F;
localparam [1:0] KD_TTI_ADDR_TABLE_TX = 2'd0;
localparam [1:0] KD_TTI_ADDR_TABLE_EXP = 2'd1;
localparam [1:0] KD_TTI_ADDR_TABLE_ACC = 2'd2;
localparam KD_TTI_RDATA_VALID = 8;
localparam KD_TTI_RDATA_UNCORR = 9;

// TTI_STATUS fields
localparam KD_TTI_ST_TX_VALID = 0;
localparam KD_TTI_ST_EXP_VALID = 8;
localparam KD_TTI_ST_RX_VALID = 16;
localparam KD_TTI_ST_TIM = 24;

// TCM_STATUSk fields
localparam KD_TCM_ST_LTC = 0;
localparam KD_TCM_ST_AIS = 1;
localparam KD_TCM_ST_LCK = 2;
localparam KD_TCM_ST_OCI = 3;
localparam KD_TCM_ST_IAE = 4;
localparam KD_TCM_ST_BIAE = 5;
localparam KD_TCM_ST_BDI = 6;
localparam KD_TCM_ST_TIM = 7;
localparam KD_TCM_ST_TSF = 8;
localparam KD_TCM_ST_DM_RUNNING = 9;
localparam KD_TCM_ST_DM_DONE = 10;
localparam KD_TCM_ST_DM_FAILED = 11;
localparam KD_TCM_ST_W = 12;
localparam KD_DM_RESULT_W = 16;

// TCM_ALARMk and TCM_IRQ_EN: the defects of TCM_STATUSk bits 8:0, then the measurement events
localparam KD_TAL_DEFECTS = 9;
localparam KD_TAL_DM_DONE = 10;
localparam KD_TAL_DM_FAILED = 11;
localparam KD_TAL_W = 12;
localparam [31:0] KD_TAL_MASK = 32'h0000_0DFF;

// TTI_ALARM and TTI_IRQ_EN
localparam KD_TTIAL_TIM = 0;
localparam KD_TTIAL_ECC_SINGLE = 8;
localparam KD_TTIAL_ECC_DOUBLE = 9;
localparam KD_TTIAL_W = 10;

// event counter index, offset = KD_REG_CNT_BASE + 4 * index
localparam KD_CNT_FEC_CORR = 0;
localparam KD_CNT_FEC_UNCORR = 1;
localparam KD_CNT_SM_BIP = 2;
localparam KD_CNT_SM_BEI = 3;
localparam KD_CNT_PM_BIP = 4;
localparam KD_CNT_PM_BEI = 5;
localparam KD_CNT_VERD_PASS = 6;
localparam KD_CNT_VERD_MISMATCH = 7;
localparam KD_CNT_VERD_REPLAY = 8;
localparam KD_CNT_VERD_NOKEY = 9;
localparam KD_CNT_VERD_LOST = 10;
localparam KD_CNT_TX_SMF = 11;
localparam KD_CNT_TX_BREAK = 12;
localparam KD_CNT_SOF_ERR = 13;
localparam KD_CNT_MFAS_ERR = 14;
localparam KD_CNT_FAS_ERR = 15;
localparam KD_CNT_SKEW_ERR = 16;
localparam KD_CNT_LANE_SLIP = 17;
localparam KD_CNT_LRX_ECC_CORR = 18;
localparam KD_CNT_LRX_ECC_UNCORR = 19;
localparam KD_CNT_FDEC_ECC_CORR = 20;
localparam KD_CNT_FDEC_ECC_UNCORR = 21;
localparam KD_CNT_STX_ECC_CORR = 22;
localparam KD_CNT_STX_ECC_UNCORR = 23;
localparam KD_CNT_SRX_ECC_CORR = 24;
localparam KD_CNT_SRX_ECC_UNCORR = 25;
localparam KD_CNT_NUM = 26;

// tandem connection counters, offset = KD_REG_TCM_CNT_BASE + 4 * index:
// near-end BIP-8 of level k at 2(k-1), far-end BEI at 2(k-1)+1, then the table errors
localparam KD_TCNT_BIP = 0;
localparam KD_TCNT_BEI = 1;
localparam KD_TCNT_TTI_ECC_CORR = 12;
localparam KD_TCNT_TTI_ECC_UNCORR = 13;
localparam KD_TCNT_NUM = 14;
localparam KD_CNT_W = 32;

// 64-bit values, offset = KD_REG_VAL_BASE + 8 * index (low word first)
localparam KD_VAL_TX_CTR0 = 0;
localparam KD_VAL_TX_CTR1 = 1;
localparam KD_VAL_RX_FLOOR0 = 2;
localparam KD_VAL_RX_FLOOR1 = 3;
localparam KD_VAL_NUM = 4;
// handoffs from pclk to clk: command bits and the configuration bus
localparam KD_OP_SNAP = 0;
localparam KD_OP_SNAP_CLEAR = 1;
localparam KD_OP_LOAD_TX = 2;
localparam KD_OP_LOAD_RX = 3;
localparam KD_OP_ZEROIZE = 4;
localparam KD_OP_TTI_WRITE = 5;
localparam KD_OP_TTI_READ = 6;
localparam KD_OP_TTI_VALIDATE = 7;
localparam KD_OP_TTI_INVALIDATE = 8;
localparam KD_OP_DM_START = 9;
localparam KD_OP_W = 10;
localparam KD_ARG_WDATA = 0;
localparam KD_ARG_BYTE = 8;
localparam KD_ARG_LAYER = 14;
localparam KD_ARG_TABLE = 17;
localparam KD_ARG_DM_LEVEL = 19;
localparam KD_ARG_W = 22;
localparam KD_XFER_RX_AID = 0;
localparam KD_XFER_TX_AID = 32;
localparam KD_XFER_MISMATCH = 64;
localparam KD_XFER_LOM = 68;
localparam KD_XFER_LOF = 100;
localparam KD_XFER_CTRL = 132;
localparam KD_XFER_TCM = 141;
localparam KD_XFER_SM_TTI = 225;
localparam KD_XFER_PM_TTI = 228;
localparam KD_XFER_W = 231;
/* verilator lint_on UNUSEDPARAM */
