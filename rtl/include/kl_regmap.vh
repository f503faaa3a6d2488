// Register map

// Identification values
localparam [31:0] REG_ID_VALUE = 32'h4B4C_4C43;
localparam [31:0] REG_VERSION_VALUE = 32'h0001_0002;

// Global registers, byte offsets
localparam [15:0] REG_ID = 16'h0000;
localparam [15:0] REG_VERSION = 16'h0004;
localparam [15:0] REG_BUILD = 16'h0008;
localparam [15:0] REG_INIT_STATUS = 16'h0010;
localparam [15:0] REG_IRQ_STATUS = 16'h0020;
localparam [15:0] REG_IRQ_ENABLE = 16'h0024;
localparam [15:0] REG_STASH_CLASS = 16'h0030;
localparam [15:0] REG_EPOCH_LOG2 = 16'h0034;
localparam [15:0] REG_SCRUB_CTRL = 16'h0038;
localparam [15:0] REG_SCRUB_INTERVAL = 16'h003C;

// Class tables, one word per class from the base
localparam [15:0] REG_WAY_MASK_BASE = 16'h0040;
localparam [15:0] REG_QUOTA_BASE = 16'h0080;
localparam [15:0] REG_MBW_BASE = 16'h00C0;
localparam REG_CLASS_STRIDE = 4;

// Maintenance
localparam [15:0] REG_MNT_CTRL = 16'h0100;
localparam [15:0] REG_MNT_STATUS = 16'h0104;
localparam [15:0] REG_MNT_SETWAY = 16'h0108;
localparam [15:0] REG_MNT_START_LO = 16'h0110;
localparam [15:0] REG_MNT_START_HI = 16'h0114;
localparam [15:0] REG_MNT_END_LO = 16'h0118;
localparam [15:0] REG_MNT_END_HI = 16'h011C;

// Per-slice windows
localparam [15:0] REG_SLICE_BASE = 16'h1000;
localparam [15:0] REG_SLICE_STRIDE = 16'h0400;
localparam REG_SLICE_WORDS = 256;

// REG_BUILD fields
localparam REG_BUILD_SLICES_LSB = 0;
localparam REG_BUILD_WAYS_LSB = 8;
localparam REG_BUILD_CORES_LSB = 16;
localparam REG_BUILD_SETS_LOG2_LSB = 24;
localparam REG_BUILD_FIELD_W = 8;

// REG_INIT_STATUS fields
localparam REG_INIT_SLICE_LSB = 0;
localparam REG_INIT_ALL_BIT = 31;

// REG_IRQ_STATUS and REG_IRQ_ENABLE bits
localparam IRQ_INIT_DONE_BIT = 0;
localparam IRQ_MNT_DONE_BIT = 1;
localparam IRQ_ERR_BIT = 2;
localparam IRQ_W = 3;

// Configuration ranges and reset values
localparam QUOTA_MIN = 1;
localparam QUOTA_MAX = 61;
localparam QUOTA_RESET = 61;
localparam EPOCH_LOG2_MIN = 10;
localparam EPOCH_LOG2_MAX = 16;
localparam EPOCH_LOG2_RESET = 12;
localparam EPOCH_LOG2_W = 5;
localparam STASH_CLASS_RESET = 0;
localparam SCRUB_INTERVAL_W = 16;
localparam [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 16'h0400;

// REG_MBW fields
localparam MBW_RATE_LSB = 0;
localparam MBW_RATE_W = 8;
localparam MBW_BURST_LSB = 8;
localparam MBW_BURST_W = 6;
localparam MBW_EN_BIT = 16;
localparam [31:0] MBW_RESET = 32'h0000_3FFF;

// Bandwidth settings of one class as sent to the slices, {EN, BURST, RATE}
localparam MBW_CFG_W = 15;

// REG_MNT_CTRL fields
localparam MNT_OP_LSB = 0;
localparam MNT_OP_W = 2;
localparam MNT_SCOPE_LSB = 2;
localparam MNT_SCOPE_W = 2;
localparam MNT_START_BIT = 31;
localparam [MNT_OP_W-1:0] MNT_OP_CLEAN = 2'd1;
localparam [MNT_OP_W-1:0] MNT_OP_INV = 2'd2;
localparam [MNT_OP_W-1:0] MNT_OP_CLEAN_INV = 2'd3;
localparam [MNT_SCOPE_W-1:0] MNT_SCOPE_SETWAY = 2'd0;
localparam [MNT_SCOPE_W-1:0] MNT_SCOPE_ALL = 2'd1;
localparam [MNT_SCOPE_W-1:0] MNT_SCOPE_RANGE = 2'd2;

// REG_MNT_STATUS bits
localparam MNT_BUSY_BIT = 0;
localparam MNT_DONE_BIT = 1;

// REG_MNT_SETWAY fields
localparam MNT_SET_LSB = 0;
localparam MNT_SET_W = 16;
localparam MNT_WAY_LSB = 16;
localparam MNT_WAY_W = 4;
localparam MNT_SLICE_LSB = 24;
localparam MNT_SLICE_W = 3;

// Slice window, word indices
localparam [7:0] SREG_LOOKUPS = 8'h00;
localparam [7:0] SREG_HITS = 8'h01;
localparam [7:0] SREG_MISSES = 8'h02;
localparam [7:0] SREG_FILLS = 8'h03;
localparam [7:0] SREG_EVICTIONS = 8'h04;
localparam [7:0] SREG_WRITEBACKS = 8'h05;
localparam [7:0] SREG_SNOOPS = 8'h06;
localparam [7:0] SREG_BACKINV = 8'h07;
localparam [7:0] SREG_ESCAPE = 8'h08;
localparam [7:0] SREG_WINNERS = 8'h09;
localparam [7:0] SREG_ATOMICS = 8'h0A;
localparam [7:0] SREG_ATOMIC_ERRORS = 8'h0B;
localparam [7:0] SREG_CNT_CLEAR = 8'h0F;
localparam [7:0] SREG_OCC_BASE = 8'h10;
localparam [7:0] SREG_CLS_HITS_BASE = 8'h20;
localparam [7:0] SREG_CLS_MISSES_BASE = 8'h30;
localparam [7:0] SREG_ERR_INFO = 8'h40;
localparam [7:0] SREG_ERR_LOC = 8'h41;
localparam [7:0] SREG_ERR_LINE_LO = 8'h42;
localparam [7:0] SREG_ERR_LINE_HI = 8'h43;
localparam [7:0] SREG_ERR_CNT_BASE = 8'h48;
localparam [7:0] SREG_ERR_CLEAR = 8'h5F;
localparam [7:0] SREG_MBW_RD_BASE = 8'h60;
localparam [7:0] SREG_MBW_WR_BASE = 8'h70;
localparam [7:0] SREG_MBW_HELD_BASE = 8'h80;

// SREG_ESCAPE fields, four bits per escape point
localparam SREG_ESCAPE_EP_W = 4;

// SREG_WINNERS fields, two bits per class
localparam SREG_WINNER_W = 2;

// SREG_ERR_INFO fields
localparam SREG_ERR_TYPE_LSB = 0;
localparam SREG_ERR_SYN_LSB = 8;
localparam SREG_ERR_OVERFLOW_BIT = 31;

// SREG_ERR_LOC fields
localparam SREG_ERR_SET_LSB = 0;
localparam SREG_ERR_WAY_LSB = 16;

// Error counters, one word per error type from ERR_TAG_CE upward
localparam SREG_ERR_CNT_NUM = 9;

// Protocol error syndrome: kind in the low half, core in the high half
localparam PERR_KIND_LSB = 0;
localparam PERR_CORE_LSB = 4;
localparam [3:0] PERR_REQ_OPCODE = 4'd1;
localparam [3:0] PERR_COMP_ACK = 4'd2;
localparam [3:0] PERR_SNP_RESP = 4'd3;
localparam [3:0] PERR_DAT_UP = 4'd4;
localparam [3:0] PERR_SLICE_ID = 4'd5;
localparam [3:0] PERR_AT_OPERAND = 4'd6;

// Tag error syndrome: the raw entry read as valid and dirty
localparam TERR_DIRTY_BIT = 7;
