// Core port and internal message layouts
//
// Core-port flit layouts do not depend on the build, so one core model
// serves every size. Fields are listed LSB first.

localparam MSG_SLICE_W = 3;
localparam MSG_CORE_W = 4;
localparam MSG_TRK_W = 6;
localparam MSG_RID_W = 5;
localparam MSG_LINE_W = 38;
localparam MSG_CLS_W = 4;
localparam MSG_DATA_W = 256;

// REQ up: opcode, request ID, class, line address
localparam REQ_OP_W = 3;
localparam REQ_OP_LSB = 0;
localparam REQ_RID_LSB = REQ_OP_LSB + REQ_OP_W;
localparam REQ_CLS_LSB = REQ_RID_LSB + MSG_RID_W;
localparam REQ_LINE_LSB = REQ_CLS_LSB + MSG_CLS_W;
localparam REQ_W = REQ_LINE_LSB + MSG_LINE_W;

localparam [REQ_OP_W-1:0] REQ_RD_SHARED = 3'd0;
localparam [REQ_OP_W-1:0] REQ_RD_UNIQUE = 3'd1;
localparam [REQ_OP_W-1:0] REQ_UPGRADE = 3'd2;
localparam [REQ_OP_W-1:0] REQ_WRITEBACK = 3'd3;
localparam [REQ_OP_W-1:0] REQ_EVICT = 3'd4;
localparam [REQ_OP_W-1:0] REQ_ATOMIC = 3'd5;

// SNP down: opcode, slice, tracker, line address
localparam SNP_OP_W = 1;
localparam SNP_OP_LSB = 0;
localparam SNP_SLICE_LSB = SNP_OP_LSB + SNP_OP_W;
localparam SNP_TRK_LSB = SNP_SLICE_LSB + MSG_SLICE_W;
localparam SNP_LINE_LSB = SNP_TRK_LSB + MSG_TRK_W;
localparam SNP_W = SNP_LINE_LSB + MSG_LINE_W;

localparam [SNP_OP_W-1:0] SNP_SHARED = 1'b0;
localparam [SNP_OP_W-1:0] SNP_INV = 1'b1;

// RSP up: opcode, slice, tracker, final state kept, data follows
localparam URSP_OP_W = 1;
localparam URSP_OP_LSB = 0;
localparam URSP_SLICE_LSB = URSP_OP_LSB + URSP_OP_W;
localparam URSP_TRK_LSB = URSP_SLICE_LSB + MSG_SLICE_W;
localparam URSP_SHARED_BIT = URSP_TRK_LSB + MSG_TRK_W;
localparam URSP_DATA_BIT = URSP_SHARED_BIT + 1;
localparam URSP_W = URSP_DATA_BIT + 1;

localparam [URSP_OP_W-1:0] URSP_SNP_RESP = 1'b0;
localparam [URSP_OP_W-1:0] URSP_COMP_ACK = 1'b1;

// DAT up: beat, kind, slice, tracker, data
localparam UDAT_BEAT_BIT = 0;
localparam UDAT_KIND_BIT = UDAT_BEAT_BIT + 1;
localparam UDAT_SLICE_LSB = UDAT_KIND_BIT + 1;
localparam UDAT_TRK_LSB = UDAT_SLICE_LSB + MSG_SLICE_W;
localparam UDAT_DATA_LSB = UDAT_TRK_LSB + MSG_TRK_W;
localparam UDAT_W = UDAT_DATA_LSB + MSG_DATA_W;

localparam UDAT_KIND_LINE = 1'b0;
localparam UDAT_KIND_AT = 1'b1;

// AT_DATA payload in the data field of its one beat: operand (the swap
// value of CAS), compare value, operation, log2 of the size, byte offset
localparam AT_OPND_W = 64;
localparam AT_FUNC_W = 4;
localparam AT_SIZE_W = 2;
localparam AT_OFFSET_W = 6;
localparam AT_OPND_LSB = 0;
localparam AT_CMP_LSB = AT_OPND_LSB + AT_OPND_W;
localparam AT_FUNC_LSB = AT_CMP_LSB + AT_OPND_W;
localparam AT_SIZE_LSB = AT_FUNC_LSB + AT_FUNC_W;
localparam AT_OFFSET_LSB = AT_SIZE_LSB + AT_SIZE_W;
localparam AT_W = AT_OFFSET_LSB + AT_OFFSET_W;

localparam [AT_FUNC_W-1:0] AT_ADD = 4'd0;
localparam [AT_FUNC_W-1:0] AT_CLR = 4'd1;
localparam [AT_FUNC_W-1:0] AT_SET = 4'd2;
localparam [AT_FUNC_W-1:0] AT_EOR = 4'd3;
localparam [AT_FUNC_W-1:0] AT_SMAX = 4'd4;
localparam [AT_FUNC_W-1:0] AT_SMIN = 4'd5;
localparam [AT_FUNC_W-1:0] AT_UMAX = 4'd6;
localparam [AT_FUNC_W-1:0] AT_UMIN = 4'd7;
localparam [AT_FUNC_W-1:0] AT_SWAP = 4'd8;
localparam [AT_FUNC_W-1:0] AT_CAS = 4'd9;
localparam [AT_FUNC_W-1:0] AT_FUNC_LAST = AT_CAS;

// RSP down: opcode, request ID, slice, tracker
localparam DRSP_OP_W = 2;
localparam DRSP_OP_LSB = 0;
localparam DRSP_RID_LSB = DRSP_OP_LSB + DRSP_OP_W;
localparam DRSP_SLICE_LSB = DRSP_RID_LSB + MSG_RID_W;
localparam DRSP_TRK_LSB = DRSP_SLICE_LSB + MSG_SLICE_W;
localparam DRSP_W = DRSP_TRK_LSB + MSG_TRK_W;

localparam [DRSP_OP_W-1:0] DRSP_COMP = 2'd0;
localparam [DRSP_OP_W-1:0] DRSP_WB_GO = 2'd1;
localparam [DRSP_OP_W-1:0] DRSP_WB_STALE = 2'd2;
localparam [DRSP_OP_W-1:0] DRSP_AT_GO = 2'd3;

// DAT down: opcode, error flag, beat, request ID, slice, tracker, data
localparam DDAT_OP_W = 2;
localparam DDAT_OP_LSB = 0;
localparam DDAT_ERR_BIT = DDAT_OP_LSB + DDAT_OP_W;
localparam DDAT_BEAT_BIT = DDAT_ERR_BIT + 1;
localparam DDAT_RID_LSB = DDAT_BEAT_BIT + 1;
localparam DDAT_SLICE_LSB = DDAT_RID_LSB + MSG_RID_W;
localparam DDAT_TRK_LSB = DDAT_SLICE_LSB + MSG_SLICE_W;
localparam DDAT_DATA_LSB = DDAT_TRK_LSB + MSG_TRK_W;
localparam DDAT_W = DDAT_DATA_LSB + MSG_DATA_W;

localparam [DDAT_OP_W-1:0] DDAT_DATA_S = 2'd0;
localparam [DDAT_OP_W-1:0] DDAT_DATA_E = 2'd1;
localparam [DDAT_OP_W-1:0] DDAT_DATA_AT = 2'd2;

// Credits the block grants a core after reset, per channel
localparam CREDITS_REQ = 4;
localparam CREDITS_URSP = 4;
localparam CREDITS_UDAT = 8;

// Lookup operations inside a slice; the first five match REQ opcodes, and
// OP_ATOMIC stands for REQ_ATOMIC
localparam OP_W = 4;
localparam [OP_W-1:0] OP_RD_SHARED = 4'd0;
localparam [OP_W-1:0] OP_RD_UNIQUE = 4'd1;
localparam [OP_W-1:0] OP_UPGRADE = 4'd2;
localparam [OP_W-1:0] OP_WRITEBACK = 4'd3;
localparam [OP_W-1:0] OP_EVICT = 4'd4;
localparam [OP_W-1:0] OP_DEV_RD = 4'd5;
localparam [OP_W-1:0] OP_DEV_WR = 4'd6;
localparam [OP_W-1:0] OP_STASH_WR = 4'd7;
localparam [OP_W-1:0] OP_MNT_CLEAN = 4'd8;
localparam [OP_W-1:0] OP_MNT_INV = 4'd9;
localparam [OP_W-1:0] OP_MNT_CLEAN_INV = 4'd10;
localparam [OP_W-1:0] OP_SW_CLEAN = 4'd11;
localparam [OP_W-1:0] OP_SW_INV = 4'd12;
localparam [OP_W-1:0] OP_SW_CLEAN_INV = 4'd13;
localparam [OP_W-1:0] OP_SCRUB = 4'd14;
localparam [OP_W-1:0] OP_ATOMIC = 4'd15;

// Lookup sources at ingress
localparam SRC_W = 3;
localparam [SRC_W-1:0] SRC_CORE = 3'd0;
localparam [SRC_W-1:0] SRC_STASH = 3'd1;
localparam [SRC_W-1:0] SRC_MNT = 3'd2;
localparam [SRC_W-1:0] SRC_SCRUB = 3'd3;

// Stash line operation, stash unit to the home slice, sent with its data:
// opcode, handle, class, whole-line flag, line address, strobes, data
localparam STQ_HANDLE_W = 6;
localparam STQ_OP_LSB = 0;
localparam STQ_HANDLE_LSB = STQ_OP_LSB + OP_W;
localparam STQ_CLS_LSB = STQ_HANDLE_LSB + STQ_HANDLE_W;
localparam STQ_FULL_BIT = STQ_CLS_LSB + MSG_CLS_W;
localparam STQ_LINE_LSB = STQ_FULL_BIT + 1;
localparam STQ_STRB_LSB = STQ_LINE_LSB + MSG_LINE_W;
localparam STQ_DATA_LSB = STQ_STRB_LSB + 64;
localparam STQ_W = STQ_DATA_LSB + 2 * MSG_DATA_W;

// Reads use handles below this, so the handle fits the RID field of DAT down
localparam STQ_RD_HANDLES = 32;

// Stash write performed, slice to stash unit: handle, response
localparam STC_HANDLE_LSB = 0;
localparam STC_RESP_LSB = STC_HANDLE_LSB + STQ_HANDLE_W;
localparam STC_W = STC_RESP_LSB + 2;

localparam [1:0] STC_OKAY = 2'b00;
localparam [1:0] STC_SLVERR = 2'b10;
