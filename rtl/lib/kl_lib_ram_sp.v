// Single-port RAM

module kl_lib_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                                         clk,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output wire [                            WIDTH-1:0] rdata
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_MAX_BITS = 4096;
  localparam NUM_KINDS = 9;
  localparam SHALLOW_DEPTH = 64;

  // Macro depth by kind
  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        0: kind_depth = 2048;
        1: kind_depth = 256;
        2: kind_depth = 64;
        3: kind_depth = 128;
        4: kind_depth = 256;
        5: kind_depth = 256;
        default: kind_depth = 64;
      endcase
    end
  endfunction

  // Macro width by kind
  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        0: kind_width = 39;
        1: kind_width = 256;
        2: kind_width = 256;
        3: kind_width = 64;
        4: kind_width = 34;
        5: kind_width = 32;
        6: kind_width = 28;
        7: kind_width = 25;
        default: kind_width = 21;
      endcase
    end
  endfunction

  `include "kl_lib_ram_pick.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem     [0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // Write or read one word
      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      localparam KIND = pick_kind(DEPTH);
      localparam MACRO_DEPTH = kind_depth(KIND);
      localparam MACRO_WIDTH = kind_width(KIND);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam PAD_W = COLS * MACRO_WIDTH;

      wire [ADDR_W+MACRO_ADDR_W-1:0] addr_ext;
      wire [       MACRO_ADDR_W-1:0] tile_addr;
      wire [  WIDTH+MACRO_WIDTH-1:0] wdata_ext;
      wire [              PAD_W-1:0] wdata_pad;
      wire [         ROWS*PAD_W-1:0] row_rdata;

      assign addr_ext  = {{MACRO_ADDR_W{1'b0}}, addr};
      assign tile_addr = addr_ext[MACRO_ADDR_W-1:0];
      assign wdata_ext = {{MACRO_WIDTH{1'b0}}, wdata};
      assign wdata_pad = wdata_ext[PAD_W-1:0];

      genvar row;
      genvar col;

      if (ROWS == 1) begin : g_one_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          kl_lib_ram_sp_macro #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .DATA_W(MACRO_WIDTH)
          ) u_tile (
              .clk  (clk),
              .en   (en),
              .we   (we),
              .addr (tile_addr),
              .wdata(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end

        assign rdata = row_rdata[WIDTH-1:0];
      end else begin : g_rows
        localparam ROW_W = $clog2(ROWS);

        wire [ROW_W-1:0] addr_row;
        reg  [ROW_W-1:0] rd_row_q;

        assign addr_row = addr[MACRO_ADDR_W+:ROW_W];

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          for (col = 0; col < COLS; col = col + 1) begin : g_col
            kl_lib_ram_sp_macro #(
                .KIND  (KIND),
                .ADDR_W(MACRO_ADDR_W),
                .DATA_W(MACRO_WIDTH)
            ) u_tile (
                .clk  (clk),
                .en   (en && (addr_row == row)),
                .we   (we),
                .addr (tile_addr),
                .wdata(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rdata(row_rdata[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end

        // Remember which row answers the read
        always @(posedge clk) begin
          if (en && !we) begin
            rd_row_q <= addr_row;
          end
        end

        assign rdata = row_rdata[rd_row_q*PAD_W+:WIDTH];
      end
    end
  endgenerate

endmodule
