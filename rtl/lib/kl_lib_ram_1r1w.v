// One-read one-write RAM

module kl_lib_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                                         clk,
    input  wire                                         rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [                            WIDTH-1:0] rd_data,
    input  wire                                         wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  wire [                            WIDTH-1:0] wr_data
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_MAX_BITS = 4096;

  `include "kl_lib_ram_regfile_kinds.vh"
  `include "kl_lib_ram_pick.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem       [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      // Write one word
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read one word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_macro
      localparam KIND = pick_kind(DEPTH);
      localparam MACRO_DEPTH = kind_depth(KIND);
      localparam MACRO_WIDTH = kind_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam PAD_W = COLS * MACRO_WIDTH;

      wire [ADDR_W+MACRO_ADDR_W-1:0] rd_addr_ext;
      wire [ADDR_W+MACRO_ADDR_W-1:0] wr_addr_ext;
      wire [       MACRO_ADDR_W-1:0] rd_tile_addr;
      wire [       MACRO_ADDR_W-1:0] wr_tile_addr;
      wire [  WIDTH+MACRO_WIDTH-1:0] wr_data_ext;
      wire [              PAD_W-1:0] wr_data_pad;
      wire [         ROWS*PAD_W-1:0] row_rd_data;

      assign rd_addr_ext  = {{MACRO_ADDR_W{1'b0}}, rd_addr};
      assign wr_addr_ext  = {{MACRO_ADDR_W{1'b0}}, wr_addr};
      assign rd_tile_addr = rd_addr_ext[MACRO_ADDR_W-1:0];
      assign wr_tile_addr = wr_addr_ext[MACRO_ADDR_W-1:0];
      assign wr_data_ext  = {{MACRO_WIDTH{1'b0}}, wr_data};
      assign wr_data_pad  = wr_data_ext[PAD_W-1:0];

      genvar row;
      genvar col;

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
              .wr_en  (wr_en),
              .wr_addr(wr_tile_addr),
              .wr_data(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wr_mask({MACRO_WIDTH{1'b1}})
          );
        end

        assign rd_data = row_rd_data[WIDTH-1:0];
      end else begin : g_rows
        localparam ROW_W = $clog2(ROWS);

        wire [ROW_W-1:0] rd_row;
        wire [ROW_W-1:0] wr_row;
        reg  [ROW_W-1:0] rd_row_q;

        assign rd_row = rd_addr[MACRO_ADDR_W+:ROW_W];
        assign wr_row = wr_addr[MACRO_ADDR_W+:ROW_W];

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
                .wr_en  (wr_en && (wr_row == row)),
                .wr_addr(wr_tile_addr),
                .wr_data(wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wr_mask({MACRO_WIDTH{1'b1}})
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
    end
  endgenerate

endmodule
