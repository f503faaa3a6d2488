// Encodings passed between the units of a slice
//
// Needs kl_params.vh and kl_msg.vh first.

// Lookup result kinds at P4
localparam RES_W = 3;
localparam [RES_W-1:0] RES_HIT = 3'd0;
localparam [RES_W-1:0] RES_MISS = 3'd1;
localparam [RES_W-1:0] RES_CHAIN = 3'd2;
localparam [RES_W-1:0] RES_EVB_WAIT = 3'd3;
localparam [RES_W-1:0] RES_NO_WAY = 3'd4;
localparam [RES_W-1:0] RES_REPLAY = 3'd5;
localparam [RES_W-1:0] RES_NOALLOC_MISS = 3'd6;
localparam [RES_W-1:0] RES_MNT = 3'd7;

// Tracker actions decided at P4
localparam ACT_W = 5;
localparam [ACT_W-1:0] ACT_NONE = 5'd0;
localparam [ACT_W-1:0] ACT_DATA = 5'd1;
localparam [ACT_W-1:0] ACT_COMP = 5'd2;
localparam [ACT_W-1:0] ACT_SNP_SHARED = 5'd3;
localparam [ACT_W-1:0] ACT_SNP_INV = 5'd4;
localparam [ACT_W-1:0] ACT_FILL = 5'd5;
localparam [ACT_W-1:0] ACT_WB_GO = 5'd6;
localparam [ACT_W-1:0] ACT_WB_STALE = 5'd7;
localparam [ACT_W-1:0] ACT_EVICT = 5'd8;
localparam [ACT_W-1:0] ACT_WAIT = 5'd9;
localparam [ACT_W-1:0] ACT_MNT_CLEAN = 5'd10;
localparam [ACT_W-1:0] ACT_MNT_INV = 5'd11;
localparam [ACT_W-1:0] ACT_MNT_FLUSH = 5'd12;
localparam [ACT_W-1:0] ACT_SCRUB = 5'd13;

// Stash line operations: device read, device write to memory without
// allocating, write into a resident line, write into an allocated way
localparam [ACT_W-1:0] ACT_DEV_RD = 5'd14;
localparam [ACT_W-1:0] ACT_DEV_MEM = 5'd15;
localparam [ACT_W-1:0] ACT_STASH_HIT = 5'd16;
localparam [ACT_W-1:0] ACT_STASH_FILL = 5'd17;

// Far atomics: on a resident line, or on a way allocated for the miss
localparam [ACT_W-1:0] ACT_AT_HIT = 5'd18;
localparam [ACT_W-1:0] ACT_AT_FILL = 5'd19;

// Data-array request tag, carried from the read request to D4
localparam DK_W = 2;
localparam [DK_W-1:0] DK_CORE = 2'd0;
localparam [DK_W-1:0] DK_EVB = 2'd1;
localparam [DK_W-1:0] DK_SCRUB = 2'd2;
localparam [DK_W-1:0] DK_TRK = 2'd3;

localparam DOUT_DEST_W = 5;
localparam DT_KIND_LSB = 0;
localparam DT_TRK_LSB = DT_KIND_LSB + DK_W;
localparam DT_DEST_LSB = DT_TRK_LSB + TRK_W;
localparam DT_OP_BIT = DT_DEST_LSB + DOUT_DEST_W;
localparam DT_RID_LSB = DT_OP_BIT + 1;
localparam DT_EVB_LSB = DT_RID_LSB + MSG_RID_W;
localparam DT_HIT_BIT = DT_EVB_LSB + EVB_W;
localparam DTAG_W = DT_HIT_BIT + 1;

// Error event sources into the slice's log
localparam ERR_SRC_NUM = 9;
localparam ERR_SRC_PIPE = 0;
localparam ERR_SRC_REPL = 1;
localparam ERR_SRC_DATA = 2;
localparam ERR_SRC_TRK = 3;
localparam ERR_SRC_SNP = 4;
localparam ERR_SRC_EVB = 5;
localparam ERR_SRC_ING = 6;

// Register bus inside the block
localparam REGS_SLICE_AW = 8;
localparam QUOTA_W = 7;
localparam OCC_W = 16;

// Bandwidth balances, signed, in 1/256 of a line
localparam MBW_BAL_W = 16;
localparam MBW_FRAC_W = 8;
