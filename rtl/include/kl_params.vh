// Build parameters and derived widths
//
// Included inside every module that declares NUM_SLICES, NUM_SETS,
// NUM_WAYS and NUM_CORES as parameters.

// Addresses
localparam ADDR_W = 44;
localparam LINE_OFFSET_W = 6;
localparam LINE_W = ADDR_W - LINE_OFFSET_W;
localparam LINE_BITS = 512;
localparam BEAT_BITS = 256;
localparam BEAT_BYTES = 32;
localparam LINE_BYTES = 64;

// Build sizes
localparam SLICE_BITS = $clog2(NUM_SLICES);
localparam SLICE_W = (SLICE_BITS > 0) ? SLICE_BITS : 1;
localparam SET_W = $clog2(NUM_SETS);
localparam WAY_W = $clog2(NUM_WAYS);
localparam CORE_W = $clog2(NUM_CORES);
localparam TAG_W = LINE_W - SLICE_BITS - SET_W;

// Classes of service
localparam NUM_CLASSES = 16;
localparam CLS_W = 4;

// Trackers and their pools. A proof at a small size may define KL_TRK_NUM
// as a power of two of 8 or more. Every shipped build leaves it undefined.
`ifdef KL_TRK_NUM
localparam TRK_NUM = `KL_TRK_NUM;
localparam TRK_W = $clog2(`KL_TRK_NUM);
localparam TRK_GEN_NUM = `KL_TRK_NUM - 3;
`else
localparam TRK_NUM = 64;
localparam TRK_W = 6;
localparam TRK_GEN_NUM = 61;
`endif
localparam TRK_WB_NUM = 1;
localparam TRK_SNP_NUM = 2;
localparam TRK_GEN_BASE = 0;
localparam TRK_WB_BASE = TRK_GEN_BASE + TRK_GEN_NUM;
localparam TRK_SNP_BASE = TRK_WB_BASE + TRK_WB_NUM;

localparam POOL_W = 2;
localparam [POOL_W-1:0] POOL_GEN = 2'd0;
localparam [POOL_W-1:0] POOL_WB = 2'd1;
localparam [POOL_W-1:0] POOL_SNP = 2'd2;

// Eviction buffer and return buffer
localparam EVB_NUM = 64;
localparam EVB_W = 6;
localparam RB_NUM = 16;
localparam RB_W = 4;

// RAM banking
localparam TAG_BANKS = 4;
localparam TAG_BANK_W = 2;
localparam DATA_BANKS = 4;
localparam DATA_BANK_W = 2;

// Data-out destinations: cores, then the stash unit
localparam NUM_DEST = NUM_CORES + 1;
localparam DEST_W = $clog2(NUM_CORES + 1);
localparam DEST_STASH = NUM_CORES;
