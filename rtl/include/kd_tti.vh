// Trail trace tables

// layers: receive 0 SM, 1 PM, 2-7 TCM1-TCM6, transmit the same without PM
localparam KD_TTI_RX_LAYERS = 8;
localparam KD_TTI_TX_LAYERS = 7;
localparam KD_TTI_LAYER_W = 3;
localparam KD_TTI_TIM_MODE_W = 2;

// multiframe
localparam KD_TTI_BYTES = 64;
localparam KD_TTI_BYTE_W = 6;
localparam KD_TTI_SAPI_FIRST = 0;
localparam KD_TTI_DAPI_FIRST = 16;
localparam KD_TTI_EXP_BYTES = 32;

// TIM compare modes
localparam [1:0] KD_TTI_TIM_OFF = 2'd0;
localparam [1:0] KD_TTI_TIM_SAPI = 2'd1;
localparam [1:0] KD_TTI_TIM_DAPI = 2'd2;
localparam [1:0] KD_TTI_TIM_BOTH = 2'd3;

// window tables
localparam KD_TTI_TABLE_W = 2;
localparam [1:0] KD_TTI_TABLE_TX = 2'd0;
localparam [1:0] KD_TTI_TABLE_EXP = 2'd1;
localparam [1:0] KD_TTI_TABLE_ACC = 2'd2;

// RAM words of three bytes and six check bits
localparam KD_TTI_LANES = 3;
localparam KD_TTI_DATA_W = 24;
localparam KD_TTI_CHECK_W = 6;
localparam KD_TTI_CODE_W = 30;
localparam KD_TTI_WORD_W = 5;
localparam KD_TTI_WORDS = 22;
localparam KD_TTI_EXP_WORDS = 11;

// RAM layout, every region ordered word first, then layer
localparam KD_TTI_ADDR_W = 10;
localparam KD_TTI_RX_BASE = 0;
localparam KD_TTI_TX_BASE = 352;
localparam KD_TTI_EXP_BASE = 528;
localparam KD_TTI_DEPTH = 616;

// cycles from a transmit fetch request to tx_tti_valid, at most
localparam KD_TTI_FETCH_DEADLINE = 16;

// sequencer accesses
localparam KD_TTI_OP_W = 3;
localparam [2:0] KD_TTI_OP_FETCH = 3'd0;
localparam [2:0] KD_TTI_OP_CMP = 3'd1;
localparam [2:0] KD_TTI_OP_EXP = 3'd2;
localparam [2:0] KD_TTI_OP_WR = 3'd3;
localparam [2:0] KD_TTI_OP_WIN_RD = 3'd4;
localparam [2:0] KD_TTI_OP_WIN_WR = 3'd5;
