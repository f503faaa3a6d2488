// Bandwidth regulator checkers

module kl_chk_mbw #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [16*15-1:0] cfg_mbw,
    input logic mbw_gnt_valid,
    input logic [3:0] mbw_gnt_cls,
    input logic mbw_gnt_rd,
    input logic mbw_gnt_wr,
    input logic [15:0] mbw_allow,
    input logic [16*16-1:0] bal_q
);

  // Settings are packed {EN, BURST, RATE} and balances are 16-bit signed,
  // in 1/256 of a line
  localparam int CFG_W = 15;
  localparam int BAL_W = 16;
  localparam int LINE = 256;
  localparam int BAL_FLOOR = -2 * LINE;
  localparam int BAL_RESET = 64 * LINE;

  // A grant charges one or two lines
  a_charge_lines :
  assert property (@(posedge clk) disable iff (!rst_n) mbw_gnt_valid |-> (mbw_gnt_rd || mbw_gnt_wr))
  else $error("kl_chk_mbw: grant of class %0d charges no line in %m", mbw_gnt_cls);

  genvar c;
  generate
    for (c = 0; c < 16; c = c + 1) begin : g_cls
      wire [CFG_W-1:0] cfg = cfg_mbw[c*CFG_W+:CFG_W];
      wire en = cfg[14];
      wire [5:0] burst = cfg[13:8];
      wire [7:0] rate = cfg[7:0];
      wire signed [BAL_W-1:0] bal = bal_q[c*BAL_W+:BAL_W];
      wire charged = mbw_gnt_valid && (mbw_gnt_cls == c);
      int cap;
      int lines;
      int step_sum;
      int ref_bal;
      int ref_next;
      int cap_q;
      logic [CFG_W-1:0] cfg_q;
      logic allow_q;
      logic charged_q;
      int held_q;
      int held_now;
      int held_limit;

      // Recompute the balance from the settings and the charges
      always_comb begin
        cap = LINE * (int'(burst) + 1);
        lines = charged ? int'(mbw_gnt_rd) + int'(mbw_gnt_wr) : 0;
        step_sum = ref_bal + int'(rate) + 1 - LINE * lines;
        if (!en) ref_next = cap;
        else ref_next = (step_sum > cap) ? cap : step_sum;
      end

      // Count the cycles the class has been held under unchanged settings
      always_comb begin
        held_limit = 2 * ((LINE + int'(rate)) / (int'(rate) + 1));
        if (mbw_allow[c]) held_now = 0;
        else if (cfg != cfg_q) held_now = 1;
        else held_now = held_q + 1;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ref_bal <= BAL_RESET;
          cap_q <= BAL_RESET;
          cfg_q <= '0;
          allow_q <= 1'b1;
          charged_q <= 1'b0;
          held_q <= 0;
        end else begin
          ref_bal <= ref_next;
          cap_q <= cap;
          cfg_q <= cfg;
          allow_q <= mbw_allow[c];
          charged_q <= charged;
          held_q <= held_now;
        end
      end

      // Keep the balance the specification gives, within its range
      a_bal_ref :
      assert property (@(posedge clk) disable iff (!rst_n) int'(bal) == ref_bal)
      else $error("kl_chk_mbw: class %0d balance %0d, expected %0d in %m", c, int'(bal), ref_bal);

      a_bal_floor :
      assert property (@(posedge clk) disable iff (!rst_n) int'(bal) >= BAL_FLOOR)
      else $error("kl_chk_mbw: class %0d balance %0d below two lines of debt in %m", c, int'(bal));

      a_bal_cap :
      assert property (@(posedge clk) disable iff (!rst_n) int'(bal) <= cap_q)
      else
        $error("kl_chk_mbw: class %0d balance %0d above the burst %0d in %m", c, int'(bal), cap_q);

      // Allow from the enable and the sign of the balance
      a_allow :
      assert property (@(posedge clk) disable iff (!rst_n) mbw_allow[c] == (!en || bal >= 0))
      else
        $error(
            "kl_chk_mbw: class %0d allow %0b with balance %0d in %m", c, mbw_allow[c], int'(bal)
        );

      // Charge only an allowed class
      a_grant_allowed :
      assert property (@(posedge clk) disable iff (!rst_n) charged |-> mbw_allow[c])
      else $error("kl_chk_mbw: class %0d charged while held in %m", c);

      // Withdraw the allow only after a charge, which the grant order relies on
      a_allow_falls_after_grant :
      assert property (@(posedge clk) disable iff (!rst_n) (allow_q && !mbw_allow[c]) |-> charged_q)
      else $error("kl_chk_mbw: class %0d held without a charge in %m", c);

      // Allow a held class again within twice the refill time of a line
      a_allowed_again :
      assert property (@(posedge clk) disable iff (!rst_n) held_now <= held_limit)
      else
        $error(
            "kl_chk_mbw: class %0d held %0d cycles at rate %0d, limit %0d in %m",
            c,
            held_now,
            rate,
            held_limit
        );
    end
  endgenerate

endmodule

module kl_chk_mbw_grant #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS = 2048,
    parameter NUM_WAYS = 16,
    parameter NUM_CORES = 16,
    parameter TRKS = 64,
    parameter LINE_BITS = 38,
    parameter FAIR_QUOTA = TRKS
) (
    input logic clk,
    input logic rst_n,
    input logic [TRKS-1:0] rq_mem,
    input logic [TRKS-1:0] mem_rd_all,
    input logic [TRKS-1:0] mem_wr_all,
    input logic [TRKS*4-1:0] cls_all,
    input logic [TRKS*LINE_BITS-1:0] line_all,
    input logic [15:0] mbw_allow,
    input logic axim_ar_ready,
    input logic [TRKS-1:0] gnt_mem,
    input logic trk_ar_valid,
    input logic [$clog2(TRKS)-1:0] trk_ar_id,
    input logic [LINE_BITS-1:0] trk_ar_line,
    input logic mbw_gnt_valid,
    input logic [3:0] mbw_gnt_cls,
    input logic mbw_gnt_rd,
    input logic mbw_gnt_wr,
    input logic [$clog2(TRKS)-1:0] mbw_gnt_trk,
    input logic [15:0] mbw_ask_cls
);

  // Asks of each class and asks that their class allows
  logic [15:0] cls_ask;
  logic [TRKS-1:0] ask_allowed;

  always_comb begin
    cls_ask = '0;
    for (int t = 0; t < TRKS; t++) begin
      if (rq_mem[t]) cls_ask[cls_all[t*4+:4]] = 1'b1;
      ask_allowed[t] = rq_mem[t] && mbw_allow[cls_all[t*4+:4]];
    end
  end

  // Grant at most one ask per cycle, reported alike on both sides
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_mem))
  else $error("kl_chk_mbw_grant: several grants %h in one cycle in %m", gnt_mem);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mbw_gnt_valid == (gnt_mem != '0))
  else $error("kl_chk_mbw_grant: grant valid %0b with grants %h in %m", mbw_gnt_valid, gnt_mem);

  a_grant_trk :
  assert property (@(posedge clk) disable iff (!rst_n) mbw_gnt_valid |-> gnt_mem[mbw_gnt_trk])
  else $error("kl_chk_mbw_grant: granted tracker %0d not in %h in %m", mbw_gnt_trk, gnt_mem);

  a_grant_fields :
  assert property (@(posedge clk) disable iff (!rst_n) mbw_gnt_valid |->
      (mbw_gnt_cls == cls_all[mbw_gnt_trk*4+:4]) && (mbw_gnt_rd == mem_rd_all[mbw_gnt_trk]) &&
      (mbw_gnt_wr == mem_wr_all[mbw_gnt_trk]))
  else
    $error(
        "kl_chk_mbw_grant: grant of tracker %0d reports another class or charge in %m", mbw_gnt_trk
    );

  // Never grant a class whose allow is clear
  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) mbw_gnt_valid |-> mbw_allow[mbw_gnt_cls])
  else
    $error(
        "kl_chk_mbw_grant: tracker %0d granted in held class %0d in %m", mbw_gnt_trk, mbw_gnt_cls
    );

  // A read's grant is its AR handshake, and the AR waits unchanged
  a_ar_is_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trk_ar_valid && axim_ar_ready) == (mbw_gnt_valid && mbw_gnt_rd))
  else $error("kl_chk_mbw_grant: AR handshake and read grant differ in %m");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ar_valid && axim_ar_ready |->
      (trk_ar_id == mbw_gnt_trk) && (trk_ar_line == line_all[trk_ar_id*LINE_BITS+:LINE_BITS]))
  else
    $error("kl_chk_mbw_grant: AR of tracker %0d carries another tracker or line in %m", trk_ar_id);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) trk_ar_valid && !axim_ar_ready |=>
      trk_ar_valid && $stable(
      {trk_ar_id, trk_ar_line}
  ))
  else $error("kl_chk_mbw_grant: AR withdrawn or changed before its handshake in %m");

  // Report the classes with asks a cycle late, from a register
  logic [15:0] cls_ask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cls_ask_q <= '0;
    else cls_ask_q <= cls_ask;
  end

  a_ask_cls :
  assert property (@(posedge clk) disable iff (!rst_n) mbw_ask_cls == cls_ask_q)
  else
    $error(
        "kl_chk_mbw_grant: classes with asks %h, expected %h in %m",
        $sampled(
            mbw_ask_cls
        ),
        $sampled(
            cls_ask_q
        )
    );

  // Grant within three cycles while an allowed ask waits and AR is ready.
  // This holds because an allow is withdrawn only after a grant of its class.
  int stall_q;
  int stall_now;

  always_comb begin
    if ((ask_allowed != '0) && axim_ar_ready && !mbw_gnt_valid) stall_now = stall_q + 1;
    else stall_now = 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= 0;
    else stall_q <= stall_now;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_now <= 3)
  else $error("kl_chk_mbw_grant: allowed asks waited %0d cycles with no grant in %m", stall_now);

  genvar t;
  generate
    for (t = 0; t < TRKS; t = t + 1) begin : g_trk
      wire [3:0] cls = cls_all[t*4+:4];
      logic granted_q;
      int behind_q;
      int behind_now;

      // Grant only an ask, and each ask once
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) granted_q <= 1'b0;
        else granted_q <= rq_mem[t] && (granted_q || gnt_mem[t]);
      end

      a_grant_asked :
      assert property (@(posedge clk) disable iff (!rst_n) gnt_mem[t] |-> rq_mem[t])
      else $error("kl_chk_mbw_grant: tracker %0d granted without an ask in %m", t);

      a_grant_once :
      assert property (@(posedge clk) disable iff (!rst_n) !(gnt_mem[t] && granted_q))
      else $error("kl_chk_mbw_grant: ask of tracker %0d granted twice in %m", t);

      // The tracker keeps its ask unchanged until the grant and then drops it
      a_ask_held :
      assert property (@(posedge clk) disable iff (!rst_n) rq_mem[t] && !gnt_mem[t] |=>
          rq_mem[t] && $stable(
          {cls, mem_rd_all[t], mem_wr_all[t], line_all[t*LINE_BITS+:LINE_BITS]}
      ))
      else
        $error(
            "kl_chk_mbw_grant: ask of tracker %0d withdrawn or changed before its grant in %m", t
        );

      // The arbiter takes the class a cycle before the ask
      logic ask_q;
      logic [3:0] cls_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ask_q <= 1'b0;
          cls_q <= '0;
        end else begin
          ask_q <= rq_mem[t];
          cls_q <= cls;
        end
      end

      a_ask_class_settled :
      assert property (@(posedge clk) disable iff (!rst_n) rq_mem[t] && !ask_q |-> cls == cls_q)
      else $error("kl_chk_mbw_grant: tracker %0d asks in the cycle its class changes in %m", t);

      a_ask_dropped :
      assert property (@(posedge clk) disable iff (!rst_n) gnt_mem[t] |=> !rq_mem[t])
      else $error("kl_chk_mbw_grant: tracker %0d still asks after its grant in %m", t);

      a_ask_charge :
      assert property (@(posedge clk) disable iff (!rst_n) rq_mem[t] |-> (mem_rd_all[t] || mem_wr_all[t]))
      else $error("kl_chk_mbw_grant: ask of tracker %0d charges no line in %m", t);

      // Wait behind fewer grants of the own class than the class has trackers
      always_comb begin
        if (!rq_mem[t] || gnt_mem[t]) behind_now = 0;
        else behind_now = behind_q + int'(mbw_gnt_valid && (mbw_gnt_cls == cls));
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) behind_q <= 0;
        else behind_q <= behind_now;
      end

      a_fair_own_class :
      assert property (@(posedge clk) disable iff (!rst_n) behind_now <= FAIR_QUOTA - 1)
      else
        $error(
            "kl_chk_mbw_grant: ask of tracker %0d waited behind %0d grants of class %0d in %m",
            t,
            behind_now,
            cls
        );
    end
  endgenerate

  // Between two grants of a class that asks and is allowed throughout, grant
  // other classes at most once each
  genvar c;
  generate
    for (c = 0; c < 16; c = c + 1) begin : g_cls
      wire  own_grant = mbw_gnt_valid && (mbw_gnt_cls == c);
      logic armed_q;
      int   others_q;
      logic armed_now;
      int   others_now;

      always_comb begin
        if (own_grant) begin
          armed_now  = 1'b1;
          others_now = 0;
        end else if (armed_q && cls_ask[c] && mbw_allow[c]) begin
          armed_now  = 1'b1;
          others_now = others_q + int'(mbw_gnt_valid);
        end else begin
          armed_now  = 1'b0;
          others_now = 0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          armed_q  <= 1'b0;
          others_q <= 0;
        end else begin
          armed_q  <= armed_now;
          others_q <= others_now;
        end
      end

      a_fair_classes :
      assert property (@(posedge clk) disable iff (!rst_n) others_now <= 15)
      else $error("kl_chk_mbw_grant: class %0d passed over by %0d grants in %m", c, others_now);
    end
  endgenerate

endmodule

bind kl_mbw kl_chk_mbw #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES)
) u_chk_mbw (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_mbw      (cfg_mbw),
    .mbw_gnt_valid(mbw_gnt_valid),
    .mbw_gnt_cls  (mbw_gnt_cls),
    .mbw_gnt_rd   (mbw_gnt_rd),
    .mbw_gnt_wr   (mbw_gnt_wr),
    .mbw_allow    (mbw_allow),
    .bal_q        (bal_q)
);

bind kl_trk_mgnt kl_chk_mbw_grant #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .NUM_CORES (NUM_CORES),
    .TRKS      (TRK_NUM),
    .LINE_BITS (LINE_W)
) u_chk_mbw_grant (
    .clk          (clk),
    .rst_n        (rst_n),
    .rq_mem       (rq_mem),
    .mem_rd_all   (mem_rd_all),
    .mem_wr_all   (mem_wr_all),
    .cls_all      (cls_all),
    .line_all     (line_all),
    .mbw_allow    (mbw_allow),
    .axim_ar_ready(axim_ar_ready),
    .gnt_mem      (gnt_mem),
    .trk_ar_valid (trk_ar_valid),
    .trk_ar_id    (trk_ar_id),
    .trk_ar_line  (trk_ar_line),
    .mbw_gnt_valid(mbw_gnt_valid),
    .mbw_gnt_cls  (mbw_gnt_cls),
    .mbw_gnt_rd   (mbw_gnt_rd),
    .mbw_gnt_wr   (mbw_gnt_wr),
    .mbw_gnt_trk  (mbw_gnt_trk),
    .mbw_ask_cls  (mbw_ask_cls)
);

// Properties of the formal proofs that the checkers above state more loosely

module kl_chk_mbw_wait (
    input logic clk,
    input logic rst_n,
    input logic [16*15-1:0] cfg_mbw,
    input logic [15:0] mbw_allow,
    input logic [16*16-1:0] bal_q
);

  genvar c;
  generate
    for (c = 0; c < 16; c = c + 1) begin : g_cls
      wire [7:0] rate = cfg_mbw[c*15+:8];
      wire en = cfg_mbw[c*15+14];
      wire signed [15:0] bal = bal_q[c*16+:16];
      logic [7:0] rate_q;
      logic en_q;
      int held_q;
      int base_q;
      int held_now;
      int base_now;
      int held_limit;

      // Count the held cycles under one RATE and EN, whatever BURST does
      always_comb begin
        held_limit = 2 * ((256 + int'(rate)) / (int'(rate) + 1));
        if (mbw_allow[c]) held_now = 0;
        else if (rate == rate_q && en == en_q && held_q != 0) held_now = held_q + 1;
        else held_now = 1;
        base_now = (held_now == 1) ? int'(bal) : base_q;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rate_q <= '0;
          en_q   <= 1'b0;
          held_q <= 0;
          base_q <= 0;
        end else begin
          rate_q <= rate;
          en_q   <= en;
          held_q <= held_now;
          base_q <= base_now;
        end
      end

      a_held_bound :
      assert property (@(posedge clk) disable iff (!rst_n) held_now <= held_limit)
      else
        $error(
            "kl_chk_mbw_wait: class %0d held %0d cycles at rate %0d, limit %0d in %m",
            c,
            held_now,
            rate,
            held_limit
        );

      // Refill a held class by RATE + 1 per cycle from at most two lines of debt
      a_held_refill :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_now == 0 || int'(bal) == base_now + (held_now - 1) * (int'(rate) + 1))
      else
        $error(
            "kl_chk_mbw_wait: class %0d balance %0d after %0d held cycles from %0d in %m",
            c,
            int'(bal),
            held_now,
            base_now
        );

      a_held_base :
      assert property (@(posedge clk) disable iff (!rst_n) held_now == 0 || base_now >= -512)
      else $error("kl_chk_mbw_wait: class %0d held from balance %0d in %m", c, base_now);
    end
  endgenerate

endmodule

module kl_chk_mbw_order #(
    parameter TRKS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [TRKS-1:0] rq_mem,
    input logic [TRKS*4-1:0] cls_all,
    input logic [TRKS-1:0] gnt_mem
);

  // Pass a waiting ask by each other tracker of its class at most once, so
  // it waits behind at most Q - 1 grants of its class, where Q counts the
  // trackers of the class that asked while it waited, itself included
  genvar t;
  generate
    for (t = 0; t < TRKS; t = t + 1) begin : g_trk
      wire [3:0] cls = cls_all[t*4+:4];
      logic [TRKS-1:0] same;
      logic [TRKS-1:0] passed_q;
      logic [TRKS-1:0] asked_q;
      int behind_q;
      logic [TRKS-1:0] passing;
      logic [TRKS-1:0] asked_now;
      int behind_now;

      always_comb begin
        for (int u = 0; u < TRKS; u++) same[u] = (u != t) && (cls_all[u*4+:4] == cls);
        passing = gnt_mem & same;
        asked_now = rq_mem[t] ? (asked_q | (rq_mem & same)) : '0;
        behind_now = rq_mem[t] ? behind_q + int'(passing != '0) : 0;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_q <= '0;
          asked_q  <= '0;
          behind_q <= 0;
        end else if (rq_mem[t] && !gnt_mem[t]) begin
          passed_q <= passed_q | passing;
          asked_q  <= asked_now;
          behind_q <= behind_now;
        end else begin
          passed_q <= '0;
          asked_q  <= '0;
          behind_q <= 0;
        end
      end

      a_pass_once :
      assert property (@(posedge clk) disable iff (!rst_n) rq_mem[t] |-> ((passed_q & passing) == '0))
      else $error("kl_chk_mbw_order: ask of tracker %0d passed twice by one tracker in %m", t);

      a_behind_asked :
      assert property (@(posedge clk) disable iff (!rst_n) behind_now <= $countones(asked_now))
      else
        $error(
            "kl_chk_mbw_order: ask of tracker %0d waited behind %0d grants of %0d trackers in %m",
            t,
            behind_now,
            $countones(
                asked_now
            )
        );
    end
  endgenerate

endmodule

bind kl_mbw kl_chk_mbw_wait u_chk_mbw_wait (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg_mbw  (cfg_mbw),
    .mbw_allow(mbw_allow),
    .bal_q    (bal_q)
);

bind kl_trk_mgnt kl_chk_mbw_order #(
    .TRKS(TRK_NUM)
) u_chk_mbw_order (
    .clk    (clk),
    .rst_n  (rst_n),
    .rq_mem (rq_mem),
    .cls_all(cls_all),
    .gnt_mem(gnt_mem)
);
