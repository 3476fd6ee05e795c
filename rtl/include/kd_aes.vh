// AES pipeline and GHASH constants

// AES-256 schedule and pipeline
localparam KD_AES_ROUNDS = 14;
localparam KD_AES_RKEYS = 15;
localparam KD_AES_KWORDS = 60;
localparam KD_AES_KWORD_W = 6;

// Keystream latency: key add, 14 rounds, output mask. A build that needs
// more stages for timing sets KD_AES_PIPELINE_DEPTH, and the security delay
// buffers follow it up to 33.
`ifdef KD_AES_PIPELINE_DEPTH
localparam KD_AES_DEPTH = `KD_AES_PIPELINE_DEPTH;
`else
localparam KD_AES_DEPTH = KD_AES_ROUNDS + 2;
`endif

// GHASH: interleaved accumulators and the merge powers
localparam KD_GHS_ACCS = 15;
localparam KD_GHS_ACC_W = 4;
localparam KD_GHS_LANES = 3;
localparam KD_GHS_MUL_STAGES = 4;
localparam KD_GHS_BLOCKS = 15232;
localparam KD_GHS_INDEX_W = 14;
localparam KD_GHS_AAD_BITS = 1360;
localparam KD_GHS_CT_BITS = 1949696;

// power table of a slot: H^1..H^16, then H^(blocks+2)..H^(blocks+12), then L*H
localparam KD_GHS_SMALL = 16;
localparam KD_GHS_BIG = 11;
localparam KD_GHS_PWRS = KD_GHS_SMALL + KD_GHS_BIG + 1;
localparam KD_GHS_POWER_W = 5;
localparam KD_GHS_POWER_LEN = KD_GHS_PWRS - 1;

// H^(blocks+1) by square and multiply, highest set bit first
localparam [15:0] KD_GHS_EXP = 16'd15233;
localparam KD_GHS_EXP_TOP = 13;

