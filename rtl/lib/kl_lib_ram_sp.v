// Single-port RAM

module kl_lib_ram_sp #(
    parameter DEPTH    = 64,
    parameter WIDTH    = 32,
    parameter CTRL_REG = 0
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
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

  // With CTRL_REG the enable, write enable and address are registered here,
  // one copy for every column of macros, so that no net drives the pins of
  // more than one column. The access then reaches the macros one cycle
  // after it is given, wdata must follow it by that cycle, and rdata comes
  // two cycles after en.
  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg  [ WIDTH-1:0] mem      [0:DEPTH-1];
      reg  [ WIDTH-1:0] rdata_q;
      wire              mem_en;
      wire              mem_we;
      wire [ADDR_W-1:0] mem_addr;

      if (CTRL_REG) begin : g_ctrl
        reg              en_q;
        reg              we_q;
        reg [ADDR_W-1:0] addr_q;

        // Register the access
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            en_q <= 1'b0;
            we_q <= 1'b0;
          end else begin
            en_q <= en;
            we_q <= we;
          end
        end

        always @(posedge clk) begin
          addr_q <= addr;
        end

        assign mem_en   = en_q;
        assign mem_we   = we_q;
        assign mem_addr = addr_q;
      end else begin : g_direct
        wire unused_rst_n = rst_n;

        assign mem_en   = en;
        assign mem_we   = we;
        assign mem_addr = addr;
      end

      // Write or read one word
      always @(posedge clk) begin
        if (mem_en && mem_we) begin
          mem[mem_addr] <= wdata;
        end
        if (mem_en && !mem_we) begin
          rdata_q <= mem[mem_addr];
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
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ADDR_W+MACRO_ADDR_W-1:0] addr_ext;
      wire [       MACRO_ADDR_W-1:0] tile_addr;
      wire [              ROW_W-1:0] addr_row;
      wire [  WIDTH+MACRO_WIDTH-1:0] wdata_ext;
      wire [              PAD_W-1:0] wdata_pad;
      wire [         ROWS*PAD_W-1:0] row_rdata;
      wire [               ROWS-1:0] row_en;

      // Macro pins of each row and column, and the row of the access
      wire [          ROWS*COLS-1:0] tile_en;
      wire [               COLS-1:0] col_we;
      wire [  COLS*MACRO_ADDR_W-1:0] col_addr;
      wire                           access_read;
      wire [              ROW_W-1:0] access_row;

      genvar row;
      genvar col;

      assign addr_ext  = {{MACRO_ADDR_W{1'b0}}, addr};
      assign tile_addr = addr_ext[MACRO_ADDR_W-1:0];
      assign wdata_ext = {{MACRO_WIDTH{1'b0}}, wdata};
      assign wdata_pad = wdata_ext[PAD_W-1:0];

      if (ROWS > 1) begin : g_row_sel
        assign addr_row = addr[MACRO_ADDR_W+:ROW_W];
      end else begin : g_one_row_sel
        assign addr_row = 1'b0;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row_en
        assign row_en[row] = en && (addr_row == row);
      end

      if (CTRL_REG) begin : g_ctrl
        reg read_q;
        reg [ROW_W-1:0] row_q;

        // Register the kind and row of the access for the read select
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            read_q <= 1'b0;
          end else begin
            read_q <= en && !we;
          end
        end

        always @(posedge clk) begin
          row_q <= addr_row;
        end

        assign access_read = read_q;
        assign access_row  = row_q;

        // Register one copy of the access for each column. The blocks are
        // kept, because synthesis would otherwise join the equal copies into
        // one register that drives every macro again.
        for (col = 0; col < COLS; col = col + 1) begin : g_col_ctrl
          reg [        ROWS-1:0] en_q;
          reg                    we_q;
          reg [MACRO_ADDR_W-1:0] addr_q;

          (* keep *)
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              en_q <= {ROWS{1'b0}};
              we_q <= 1'b0;
            end else begin
              en_q <= row_en;
              we_q <= we;
            end
          end

          (* keep *)
          always @(posedge clk) begin
            addr_q <= tile_addr;
          end

          assign tile_en[col*ROWS+:ROWS] = en_q;
          assign col_we[col] = we_q;
          assign col_addr[col*MACRO_ADDR_W+:MACRO_ADDR_W] = addr_q;
        end
      end else begin : g_direct
        wire unused_rst_n = rst_n;

        assign tile_en     = {COLS{row_en}};
        assign col_we      = {COLS{we}};
        assign col_addr    = {COLS{tile_addr}};
        assign access_read = en && !we;
        assign access_row  = addr_row;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          kl_lib_ram_sp_macro #(
              .KIND  (KIND),
              .ADDR_W(MACRO_ADDR_W),
              .DATA_W(MACRO_WIDTH)
          ) u_tile (
              .clk  (clk),
              .en   (tile_en[col*ROWS+row]),
              .we   (col_we[col]),
              .addr (col_addr[col*MACRO_ADDR_W+:MACRO_ADDR_W]),
              .wdata(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata(row_rdata[row*PAD_W+col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      if (ROWS > 1) begin : g_rows
        reg [ROW_W-1:0] rd_row_q;

        // Remember which row answers the read
        always @(posedge clk) begin
          if (access_read) begin
            rd_row_q <= access_row;
          end
        end

        assign rdata = row_rdata[rd_row_q*PAD_W+:WIDTH];
      end else begin : g_one_row
        wire unused_access = ^{access_read, access_row};

        assign rdata = row_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
