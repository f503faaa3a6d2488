// Tag array bit flips in slice 0

module kl_tag_fault #(
    parameter NUM_SLICES = 2,
    parameter NUM_SETS   = 64,
    parameter NUM_WAYS   = 8,
    parameter NUM_CORES  = 4
) (
    input logic clk,
    kl_fault_if fault
);
  `include "kl_params.vh"
  `include "kl_tag_defs.vh"

  // A bank row holds every way of one set, entry w at bits w*TE_W, with its
  // data below its check bits. Rows are cut into 46-bit tiles up to 32 rows
  // and 64-bit tiles up to 64 rows. Larger builds get no injection, and a
  // request there fails the test.
  localparam int ROWS = NUM_SETS / TAG_BANKS;
  localparam int TILE_W = (ROWS <= 32) ? 46 : 64;
  localparam int TAG_COLS = (NUM_WAYS * TE_W + TILE_W - 1) / TILE_W;

  // Entry layout for the tests
  initial begin
    fault.entry_w = TE_W;
    fault.tag_w = TAG_W;
    fault.banks = TAG_BANKS;
    fault.flipped = 0;
    fault.stuck = 0;
    fault.flip_req = 0;
    fault.stick_req = 0;
  end

  // A netlist has no named tag tiles, so a request there fails the test
`ifdef KL_GATE
  always @(fault.flip_req or fault.stick_req)
  if (fault.flip_req != 0 || fault.stick_req != 0)
    $error("[TB] tag array bits cannot be flipped in a netlist");
`else
  genvar gb;
  genvar gc;
  generate
    for (gb = 0; gb < TAG_BANKS; gb++) begin : g_bank
      for (gc = 0; gc < TAG_COLS; gc++) begin : g_col
        // Act only on a request number not yet served. Verilator runs a
        // block under a change control once at time 0 with no change, which
        // would stick bit 0 of set 0 way 0 for the whole test.
        int flip_done = 0;
        int stick_done = 0;

        if (ROWS <= 32) begin : g_tile32
          always @(fault.flip_req)
          if (fault.flip_req != flip_done) begin
            flip_done = fault.flip_req;
            if (fault.bank == gb && fault.pos / TILE_W == gc) begin
              kl_tb.dut.g_slice[0].u_slice.u_tag.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_32x46.u_macro.mem[fault.row][fault.pos % TILE_W] ^= 1'b1;
              fault.flipped++;
            end
          end

          // A stuck bit holds the inverse of the value it had when it stuck
          always @(fault.stick_req)
          if (fault.stick_req != stick_done) begin
            stick_done = fault.stick_req;
            if (fault.bank == gb && fault.pos / TILE_W == gc) begin
              fault.stuck_value = ~kl_tb.dut.g_slice[0].u_slice.u_tag.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_32x46.u_macro.mem[fault.row][fault.pos % TILE_W];
              fault.stuck = 1;
              fault.flipped++;
            end
          end

          // Force it between edges, after any write of the row
          always @(negedge clk)
          if (fault.stuck && fault.bank == gb && fault.pos / TILE_W == gc)
            kl_tb.dut.g_slice[0].u_slice.u_tag.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_32x46.u_macro.mem[fault.row][fault.pos % TILE_W] = fault.stuck_value;
        end else if (ROWS <= 64) begin : g_tile64
          always @(fault.flip_req)
          if (fault.flip_req != flip_done) begin
            flip_done = fault.flip_req;
            if (fault.bank == gb && fault.pos / TILE_W == gc) begin
              kl_tb.dut.g_slice[0].u_slice.u_tag.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_64x64.u_macro.mem[fault.row][fault.pos % TILE_W] ^= 1'b1;
              fault.flipped++;
            end
          end

          // A stuck bit holds the inverse of the value it had when it stuck
          always @(fault.stick_req)
          if (fault.stick_req != stick_done) begin
            stick_done = fault.stick_req;
            if (fault.bank == gb && fault.pos / TILE_W == gc) begin
              fault.stuck_value = ~kl_tb.dut.g_slice[0].u_slice.u_tag.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_64x64.u_macro.mem[fault.row][fault.pos % TILE_W];
              fault.stuck = 1;
              fault.flipped++;
            end
          end

          // Force it between edges, after any write of the row
          always @(negedge clk)
          if (fault.stuck && fault.bank == gb && fault.pos / TILE_W == gc)
            kl_tb.dut.g_slice[0].u_slice.u_tag.g_bank[gb].u_bank.u_tag_ram.g_one_row.g_col[gc].u_tile.g_64x64.u_macro.mem[fault.row][fault.pos % TILE_W] = fault.stuck_value;
        end
      end
    end
  endgenerate
`endif
endmodule
