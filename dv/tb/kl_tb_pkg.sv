// Testbench package

package kl_tb_pkg;
  import kl_ref_pkg::*;

  `include "kl_msg.vh"

  localparam int LINE_BITS = 512;

  // Clock period and the two points of each cycle at which models act
  localparam int CLK_PERIOD = 10;
  localparam int DRIVE_DELAY = 1;
  localparam int SAMPLE_DELAY = CLK_PERIOD - 2;

  // Core line states
  typedef enum int {
    LINE_I,
    LINE_S,
    LINE_E,
    LINE_M
  } kl_line_state_e;

  // Core-port messages
  typedef struct {
    int op;
    int rid;
    int cls;
    longint line;
  } kl_req_msg_t;

  typedef struct {
    int op;
    int slice;
    int trk;
    longint line;
  } kl_snp_msg_t;

  typedef struct {
    int op;
    int slice;
    int trk;
    bit shared;
    bit data;
  } kl_ursp_msg_t;

  typedef struct {
    int beat;
    bit kind;
    int slice;
    int trk;
    bit [MSG_DATA_W-1:0] data;
  } kl_udat_msg_t;


  typedef struct {
    int op;
    int rid;
    int slice;
    int trk;
  } kl_drsp_msg_t;

  typedef struct {
    int op;
    bit err;
    int beat;
    int rid;
    int slice;
    int trk;
    bit [MSG_DATA_W-1:0] data;
  } kl_ddat_msg_t;

  // AXI response codes
  localparam int AXI_OKAY = 0;
  localparam int AXI_SLVERR = 2;
  localparam int AXI_DECERR = 3;

  // Probe result kinds
  localparam int KIND_HIT = 0;
  localparam int KIND_MISS = 1;
  localparam int KIND_CHAIN = 2;
  localparam int KIND_EVB_WAIT = 3;
  localparam int KIND_NO_WAY = 4;
  localparam int KIND_REPLAY = 5;
  localparam int KIND_NOALLOC_MISS = 6;

  // Pack a request flit
  function automatic bit [REQ_W-1:0] kl_pack_req(kl_req_msg_t m);
    bit [REQ_W-1:0] f;
    f = '0;
    f[REQ_OP_LSB+:REQ_OP_W] = m.op;
    f[REQ_RID_LSB+:MSG_RID_W] = m.rid;
    f[REQ_CLS_LSB+:MSG_CLS_W] = m.cls;
    f[REQ_LINE_LSB+:MSG_LINE_W] = m.line;
    return f;
  endfunction

  // Pack a response flit toward the block
  function automatic bit [URSP_W-1:0] kl_pack_ursp(kl_ursp_msg_t m);
    bit [URSP_W-1:0] f;
    f = '0;
    f[URSP_OP_LSB+:URSP_OP_W] = m.op;
    f[URSP_SLICE_LSB+:MSG_SLICE_W] = m.slice;
    f[URSP_TRK_LSB+:MSG_TRK_W] = m.trk;
    f[URSP_SHARED_BIT] = m.shared;
    f[URSP_DATA_BIT] = m.data;
    return f;
  endfunction

  // Pack a data flit toward the block
  function automatic bit [UDAT_W-1:0] kl_pack_udat(kl_udat_msg_t m);
    bit [UDAT_W-1:0] f;
    f = '0;
    f[UDAT_BEAT_BIT] = m.beat[0];
    f[UDAT_KIND_BIT] = m.kind;
    f[UDAT_SLICE_LSB+:MSG_SLICE_W] = m.slice;
    f[UDAT_TRK_LSB+:MSG_TRK_W] = m.trk;
    f[UDAT_DATA_LSB+:MSG_DATA_W] = m.data;
    return f;
  endfunction

  // Pack the AT_DATA payload into the data field of its beat
  function automatic bit [MSG_DATA_W-1:0] kl_pack_at(kl_at_op_t op);
    bit [MSG_DATA_W-1:0] d;
    d = '0;
    d[AT_OPND_LSB+:AT_OPND_W] = op.operand;
    d[AT_CMP_LSB+:AT_OPND_W] = op.compare;
    d[AT_FUNC_LSB+:AT_FUNC_W] = op.func;
    d[AT_SIZE_LSB+:AT_SIZE_W] = op.size;
    d[AT_OFFSET_LSB+:AT_OFFSET_W] = op.offset;
    return d;
  endfunction

  // Unpack a snoop flit
  function automatic kl_snp_msg_t kl_unpack_snp(bit [SNP_W-1:0] f);
    kl_snp_msg_t m;
    m.op = f[SNP_OP_LSB+:SNP_OP_W];
    m.slice = f[SNP_SLICE_LSB+:MSG_SLICE_W];
    m.trk = f[SNP_TRK_LSB+:MSG_TRK_W];
    m.line = f[SNP_LINE_LSB+:MSG_LINE_W];
    return m;
  endfunction

  // Unpack a response flit toward the core
  function automatic kl_drsp_msg_t kl_unpack_drsp(bit [DRSP_W-1:0] f);
    kl_drsp_msg_t m;
    m.op = f[DRSP_OP_LSB+:DRSP_OP_W];
    m.rid = f[DRSP_RID_LSB+:MSG_RID_W];
    m.slice = f[DRSP_SLICE_LSB+:MSG_SLICE_W];
    m.trk = f[DRSP_TRK_LSB+:MSG_TRK_W];
    return m;
  endfunction

  // Unpack a data flit toward the core
  function automatic kl_ddat_msg_t kl_unpack_ddat(bit [DDAT_W-1:0] f);
    kl_ddat_msg_t m;
    m.op = f[DDAT_OP_LSB+:DDAT_OP_W];
    m.err = f[DDAT_ERR_BIT];
    m.beat = f[DDAT_BEAT_BIT];
    m.rid = f[DDAT_RID_LSB+:MSG_RID_W];
    m.slice = f[DDAT_SLICE_LSB+:MSG_SLICE_W];
    m.trk = f[DDAT_TRK_LSB+:MSG_TRK_W];
    m.data = f[DDAT_DATA_LSB+:MSG_DATA_W];
    return m;
  endfunction

  // Message names; string variables keep every simulator from padding them
  function automatic string kl_snp_name(int op);
    string name;
    if (op == SNP_INV) name = "SNP_INV";
    else name = "SNP_SHARED";
    return name;
  endfunction

  function automatic string kl_ddat_name(int op);
    string name;
    if (op == DDAT_DATA_E) name = "DATA_E";
    else if (op == DDAT_DATA_AT) name = "DATA_AT";
    else if (op == DDAT_DATA_S) name = "DATA_S";
    else name = $sformatf("DAT%0d", op);
    return name;
  endfunction

  function automatic string kl_drsp_name(int op);
    string name;
    case (op)
      DRSP_COMP: name = "COMP";
      DRSP_WB_GO: name = "WB_GO";
      DRSP_WB_STALE: name = "WB_STALE";
      DRSP_AT_GO: name = "AT_GO";
      default: name = $sformatf("RSP%0d", op);
    endcase
    return name;
  endfunction

  // Request opcode names
  function automatic string kl_req_name(int op);
    case (op)
      REQ_RD_SHARED: return "RD_SHARED";
      REQ_RD_UNIQUE: return "RD_UNIQUE";
      REQ_UPGRADE: return "UPGRADE";
      REQ_WRITEBACK: return "WRITEBACK";
      REQ_EVICT: return "EVICT";
      REQ_ATOMIC: return "ATOMIC";
      default: return $sformatf("REQ%0d", op);
    endcase
  endfunction

  `include "kl_addr_map.svh"
  `include "kl_stats.svh"
  `include "kl_stim.svh"
  `include "kl_core_model.svh"
  `include "kl_mem_model.svh"
  `include "kl_apb_agent.svh"
  `include "kl_probe_mon.svh"
  `include "kl_perf_mon.svh"
  `include "kl_dev_agent.svh"
  `include "kl_mbw_checker.svh"
  `include "kl_env.svh"
endpackage
