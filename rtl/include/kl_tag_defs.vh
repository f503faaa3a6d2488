// Tag entry and replacement state layouts
//
// Needs kl_params.vh first.

// Line states
localparam ST_W = 2;
localparam [ST_W-1:0] ST_INVALID = 2'd0;
localparam [ST_W-1:0] ST_VALID = 2'd1;
localparam [ST_W-1:0] ST_PENDING = 2'd2;

// Tag entry fields, LSB first
localparam TE_TAG_LSB = 0;
localparam TE_STATE_LSB = TE_TAG_LSB + TAG_W;
localparam TE_DIRTY_BIT = TE_STATE_LSB + ST_W;
localparam TE_EXCL_BIT = TE_DIRTY_BIT + 1;
localparam TE_CLS_LSB = TE_EXCL_BIT + 1;
localparam TE_CV_LSB = TE_CLS_LSB + CLS_W;
localparam TE_DATA_W = TE_CV_LSB + NUM_CORES;

// SECDED over the entry: six Hamming bits and an overall parity bit
// cover up to 57 data bits, which every build stays within.
localparam TE_ECC_W = 7;
localparam TE_W = TE_DATA_W + TE_ECC_W;

// Replacement state of one way, LSB first
localparam POS_W = WAY_W;
localparam EPOCH_W = 2;
localparam RS_FILL_LSB = 0;
localparam RS_RECENCY_LSB = RS_FILL_LSB + POS_W;
localparam RS_LASTHIT_LSB = RS_RECENCY_LSB + POS_W;
localparam RS_EPOCH_LSB = RS_LASTHIT_LSB + POS_W;
localparam RS_PARITY_BIT = RS_EPOCH_LSB + EPOCH_W;
localparam RS_WAY_W = RS_PARITY_BIT + 1;
localparam RS_SET_W = NUM_WAYS * RS_WAY_W;

// Replacement policies chosen by dueling
localparam POLICY_W = 2;
localparam [POLICY_W-1:0] POLICY_P0 = 2'd0;
localparam [POLICY_W-1:0] POLICY_P1 = 2'd1;
localparam [POLICY_W-1:0] POLICY_P2 = 2'd2;
localparam [POLICY_W-1:0] POLICY_LRU = 2'd3;

// Release register of the replacement engine
localparam REPL_RELEASE_W = 16;
localparam [REPL_RELEASE_W-1:0] REPL_RELEASE_SEED = 16'hACE1;
localparam [REPL_RELEASE_W-1:0] REPL_RELEASE_TAPS = 16'hB400;
localparam REPL_RELEASE_DRAW_W = 3;
