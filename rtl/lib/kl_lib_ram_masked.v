// One-read one-write RAM with a bit write mask

module kl_lib_ram_masked #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                                         clk,
    input  wire                                         rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [                            WIDTH-1:0] rd_data,
    input  wire                                         wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  wire [                            WIDTH-1:0] wr_data,
    input  wire [                            WIDTH-1:0] wr_mask
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  `include "kl_lib_ram_regfile_kinds.vh"
  `include "kl_lib_ram_pick.vh"

  // The array is built from register-file macros at every size, small ones
  // included, because only those macros take a bit write mask.
  localparam KIND = pick_kind(DEPTH);
  localparam MACRO_DEPTH = kind_depth(KIND);
  localparam MACRO_WIDTH = kind_width(KIND);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PAD_W = COLS * MACRO_WIDTH;

  wire [ADDR_W+MACRO_ADDR_W-1:0] rd_addr_ext = {{MACRO_ADDR_W{1'b0}}, rd_addr};
  wire [ADDR_W+MACRO_ADDR_W-1:0] wr_addr_ext = {{MACRO_ADDR_W{1'b0}}, wr_addr};
  wire [MACRO_ADDR_W-1:0] rd_tile_addr = rd_addr_ext[MACRO_ADDR_W-1:0];
  wire [MACRO_ADDR_W-1:0] wr_tile_addr = wr_addr_ext[MACRO_ADDR_W-1:0];
  wire [WIDTH+MACRO_WIDTH-1:0] wr_data_ext = {{MACRO_WIDTH{1'b0}}, wr_data};
  wire [WIDTH+MACRO_WIDTH-1:0] wr_mask_ext = {{MACRO_WIDTH{1'b0}}, wr_mask};
  wire [PAD_W-1:0] wr_data_pad = wr_data_ext[PAD_W-1:0];
  wire [PAD_W-1:0] wr_mask_pad = wr_mask_ext[PAD_W-1:0];
  wire [ROWS*PAD_W-1:0] row_rd_data;
  wire [COLS-1:0] col_written;

  genvar row;
  genvar col;

  // Enable only the columns that the mask touches
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_col_written
      assign col_written[col] = |wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
    end
  endgenerate

  generate
    if (ROWS == 1) begin : g_one_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        kl_lib_ram_1r1w_macro #(
            .KIND  (KIND),
            .ADDR_W(MACRO_ADDR_W),
            .DATA_W(MACRO_WIDTH)
        ) u_tile (
            .clk    (clk),
            .rd_en  (rd_en),
            .rd_addr(rd_tile_addr),
            .rd_data(row_rd_data[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wr_en  (wr_en && col_written[col]),
            .wr_addr(wr_tile_addr),
            .wr_data(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wr_mask(wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

      assign rd_data = row_rd_data[WIDTH-1:0];
    end else begin : g_rows
      localparam ROW_W = $clog2(ROWS);

      wire [ROW_W-1:0] rd_row = rd_addr[MACRO_ADDR_W+:ROW_W];
      wire [ROW_W-1:0] wr_row = wr_addr[MACRO_ADDR_W+:ROW_W];
      reg  [ROW_W-1:0] rd_row_q;

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          kl_lib_ram_1r1w_macro #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .DATA_W(MACRO_WIDTH)
          ) u_tile (
              .clk    (clk),
              .rd_en  (rd_en && (rd_row == row)),
              .rd_addr(rd_tile_addr),
              .rd_data(row_rd_data[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wr_en  (wr_en && (wr_row == row) && col_written[col]),
              .wr_addr(wr_tile_addr),
              .wr_data(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wr_mask(wr_mask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = row_rd_data[rd_row_q*PAD_W+:WIDTH];
    end
  endgenerate

endmodule
