// APB handshake properties of the register block

module kl_fv_apb #(
    parameter NUM_SLICES = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic [15:0] apb_paddr,
    input logic        apb_pready,
    input logic        apb_pslverr
);

  `include "kl_regmap.vh"

  localparam WAIT_LIMIT = 16;

  logic       access;
  logic       set_up;
  logic       global_register;
  logic       slice_window;
  logic [4:0] wait_cycles;
  logic       reset_seen;

  assign access = apb_psel && apb_penable;

  // Classify the address by the register map
  always_comb begin
    case ({apb_paddr[15:2], 2'b00})
      REG_ID, REG_VERSION, REG_BUILD, REG_INIT_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
      REG_STASH_CLASS, REG_EPOCH_LOG2, REG_SCRUB_CTRL, REG_SCRUB_INTERVAL, REG_MNT_CTRL,
      REG_MNT_STATUS, REG_MNT_SETWAY, REG_MNT_START_LO, REG_MNT_START_HI, REG_MNT_END_LO,
      REG_MNT_END_HI:
      global_register = 1'b1;
      default: global_register = apb_paddr >= REG_WAY_MASK_BASE && apb_paddr < REG_MBW_BASE + 16'h40;
    endcase
  end

  assign slice_window = apb_paddr >= REG_SLICE_BASE
      && apb_paddr < REG_SLICE_BASE + 16'(NUM_SLICES) * REG_SLICE_STRIDE;

  // Note a transfer whose setup phase the block saw out of reset. One that
  // starts before the synchronized reset is released may wait until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_up <= 1'b0;
    else if (apb_psel && !apb_penable) set_up <= 1'b1;
    else if (access && apb_pready) set_up <= 1'b0;
  end

  // Count the wait states of the access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cycles <= '0;
    else if (!access || apb_pready) wait_cycles <= '0;
    else if (wait_cycles != 5'd31) wait_cycles <= wait_cycles + 1'b1;
  end

  // Note that the block has taken its reset. A synchronized reset that starts
  // low has no falling edge, so the registers behind it are reset only at the
  // first clock edge, and the outputs before that edge are not judged.
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  // Stay quiet in reset
  a_apb_reset_quiet :
  assert property (@(posedge clk) rst_n || !reset_seen || (!apb_pready && !apb_pslverr));

  // Give an error only with ready
  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pslverr || apb_pready);

  // Answer a global register with no wait state
  a_apb_global_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && global_register && set_up) || apb_pready);

  // Answer a slice window, or a transfer begun in reset, within the limit
  a_apb_slice_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && (slice_window || !set_up)) || apb_pready || wait_cycles < 5'(WAIT_LIMIT));

endmodule
