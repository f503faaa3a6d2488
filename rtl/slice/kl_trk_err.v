// Tracker error log

module kl_trk_err #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    own_valid,
    cls_all,
    set_all,
    own_way_all,
    line_all,
    mem_err_valid,
    mem_err_trk,
    mem_err_resp,
    ack_err,
    ack_trk,
    ack_core,
    udat_err_valid,
    udat_err_trk,
    udat_err_core,
    at_err_valid,
    at_err_kind,
    at_err_core,
    at_err_trk,
    inv_valid,
    inv_cls,
    trk_occ_dec_valid,
    trk_occ_dec_cls,
    trk_err_valid,
    trk_err_type,
    trk_err_set,
    trk_err_way,
    trk_err_line,
    trk_err_syn
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_err_defs.vh"
  `include "kl_slice_defs.vh"

  input wire clk;
  input wire rst_n;

  // Tracker fields
  input wire [TRK_NUM-1:0] own_valid;
  input wire [TRK_NUM*CLS_W-1:0] cls_all;
  input wire [TRK_NUM*SET_W-1:0] set_all;
  input wire [TRK_NUM*WAY_W-1:0] own_way_all;
  input wire [TRK_NUM*LINE_W-1:0] line_all;

  // Error events
  input wire mem_err_valid;
  input wire [TRK_W-1:0] mem_err_trk;
  input wire [1:0] mem_err_resp;
  input wire ack_err;
  input wire [TRK_W-1:0] ack_trk;
  input wire [CORE_W-1:0] ack_core;
  input wire udat_err_valid;
  input wire [TRK_W-1:0] udat_err_trk;
  input wire [CORE_W-1:0] udat_err_core;
  input wire at_err_valid;
  input wire [3:0] at_err_kind;
  input wire [CORE_W-1:0] at_err_core;
  input wire [TRK_W-1:0] at_err_trk;

  // Ways invalidated for a refetch
  input wire inv_valid;
  input wire [CLS_W-1:0] inv_cls;

  // Occupancy and error log
  output reg trk_occ_dec_valid;
  output reg [CLS_W-1:0] trk_occ_dec_cls;
  output reg trk_err_valid;
  output reg [ERR_TYPE_W-1:0] trk_err_type;
  output reg [SET_W-1:0] trk_err_set;
  output reg [WAY_W-1:0] trk_err_way;
  output reg [LINE_W-1:0] trk_err_line;
  output reg [ERR_SYN_W-1:0] trk_err_syn;

  // A failed fill returns its way to invalid, and so does a refetch. A
  // refetch that meets a failed fill waits one cycle.
  wire mem_dec = mem_err_valid & own_valid[mem_err_trk];
  reg inv_pend;
  reg [CLS_W-1:0] inv_pend_cls;
  wire inv_any = inv_valid | inv_pend;
  wire [CLS_W-1:0] inv_any_cls = inv_pend ? inv_pend_cls : inv_cls;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_pend <= 1'b0;
      inv_pend_cls <= {CLS_W{1'b0}};
      trk_occ_dec_valid <= 1'b0;
      trk_occ_dec_cls <= {CLS_W{1'b0}};
    end else begin
      inv_pend <= (mem_dec & inv_any) | (inv_valid & inv_pend);
      if (inv_valid) inv_pend_cls <= inv_cls;
      trk_occ_dec_valid <= mem_dec | inv_any;
      trk_occ_dec_cls   <= mem_dec ? cls_all[mem_err_trk*CLS_W+:CLS_W] : inv_any_cls;
    end
  end

  // Error events wait one deep per source and leave one per cycle
  reg mem_pend;
  reg [TRK_W-1:0] mem_pend_trk;
  reg [1:0] mem_pend_resp;
  reg ack_pend;
  reg [TRK_W-1:0] ack_pend_trk;
  reg [CORE_W-1:0] ack_pend_core;
  reg udat_pend;
  reg [TRK_W-1:0] udat_pend_trk;
  reg [CORE_W-1:0] udat_pend_core;
  reg at_pend;
  reg [3:0] at_pend_kind;
  reg [CORE_W-1:0] at_pend_core;
  reg [TRK_W-1:0] at_pend_trk;

  // Syndromes: the protocol kind and the core, or the read response. The
  // memory master passes only an error flag, so a failed read is logged as
  // SLVERR whether memory answered SLVERR or DECERR.
  localparam [3:0] PROTO_COMP_ACK = 4'd2;
  localparam [3:0] PROTO_DAT_UP = 4'd4;
  localparam [3:0] PROTO_AT_OPND = 4'd6;
  wire [ERR_SYN_W-1:0] ack_syn = {{(4 - CORE_W) {1'b0}}, ack_pend_core, PROTO_COMP_ACK};
  wire [ERR_SYN_W-1:0] udat_syn = {{(4 - CORE_W) {1'b0}}, udat_pend_core, PROTO_DAT_UP};
  wire send_mem = mem_pend;
  wire send_ack = ack_pend & ~mem_pend;
  wire send_udat = udat_pend & ~mem_pend & ~ack_pend;
  wire send_at = at_pend & ~mem_pend & ~ack_pend & ~udat_pend;
  wire [ERR_SYN_W-1:0] at_syn = {{(4 - CORE_W) {1'b0}}, at_pend_core, at_pend_kind};
  wire [TRK_W-1:0] err_trk = send_mem ? mem_pend_trk : (send_ack ? ack_pend_trk :
      (send_udat ? udat_pend_trk : at_pend_trk));

  // A bad operand records the line of its atomic
  wire at_line = send_at & (at_pend_kind == PROTO_AT_OPND);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_pend <= 1'b0;
      mem_pend_trk <= {TRK_W{1'b0}};
      mem_pend_resp <= 2'd0;
      ack_pend <= 1'b0;
      ack_pend_trk <= {TRK_W{1'b0}};
      ack_pend_core <= {CORE_W{1'b0}};
      udat_pend <= 1'b0;
      udat_pend_trk <= {TRK_W{1'b0}};
      udat_pend_core <= {CORE_W{1'b0}};
      at_pend <= 1'b0;
      at_pend_kind <= 4'd0;
      at_pend_core <= {CORE_W{1'b0}};
      at_pend_trk <= {TRK_W{1'b0}};
    end else begin
      if (mem_err_valid) begin
        mem_pend <= 1'b1;
        mem_pend_trk <= mem_err_trk;
        mem_pend_resp <= mem_err_resp;
      end else if (send_mem) begin
        mem_pend <= 1'b0;
      end
      if (ack_err) begin
        ack_pend <= 1'b1;
        ack_pend_trk <= ack_trk;
        ack_pend_core <= ack_core;
      end else if (send_ack) begin
        ack_pend <= 1'b0;
      end
      if (udat_err_valid) begin
        udat_pend <= 1'b1;
        udat_pend_trk <= udat_err_trk;
        udat_pend_core <= udat_err_core;
      end else if (send_udat) begin
        udat_pend <= 1'b0;
      end
      if (at_err_valid) begin
        at_pend <= 1'b1;
        at_pend_kind <= at_err_kind;
        at_pend_core <= at_err_core;
        at_pend_trk <= at_err_trk;
      end else if (send_at) begin
        at_pend <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_err_valid <= 1'b0;
      trk_err_type  <= ERR_NONE;
      trk_err_set   <= {SET_W{1'b0}};
      trk_err_way   <= {WAY_W{1'b0}};
      trk_err_line  <= {LINE_W{1'b0}};
      trk_err_syn   <= {ERR_SYN_W{1'b0}};
    end else begin
      trk_err_valid <= send_mem | send_ack | send_udat | send_at;
      trk_err_type <= send_mem ? ERR_MEM_RD : ERR_PROTOCOL;
      trk_err_set <= send_mem ? set_all[err_trk*SET_W+:SET_W] : {SET_W{1'b0}};
      trk_err_way <= send_mem ? own_way_all[err_trk*WAY_W+:WAY_W] : {WAY_W{1'b0}};
      trk_err_line <= (send_mem | at_line) ? line_all[err_trk*LINE_W+:LINE_W] : {LINE_W{1'b0}};
      trk_err_syn   <= send_mem ? {{(ERR_SYN_W - 2) {1'b0}}, mem_pend_resp} : (send_ack ? ack_syn :
          (send_udat ? udat_syn : at_syn));
    end
  end

endmodule
