// RAM wrapper unit testbench

`timescale 1ns / 1ps

module tb_kl_lib_ram;

  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter DUAL = 0;
  parameter MASKED = 0;
  parameter CTRL_REG = 0;
  parameter CYCLES = 6000;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              clk;
  logic              rst_n;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] wr_mask;

  // Single-port access that reaches the RAM in this cycle, which with
  // CTRL_REG is the one given a cycle earlier, with its data given now
  logic              next_en;
  logic              next_we;
  logic [ADDR_W-1:0] next_addr;
  logic [ WIDTH-1:0] next_data;
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_data;

  // Reference memory with the pending read
  class ram_model;
    logic [WIDTH-1:0] words[int];
    bit read_pending;
    int read_addr;
    int errors;
    int reads_checked;

    function void check(logic [WIDTH-1:0] got);
      if (read_pending && words.exists(read_addr)) begin
        reads_checked++;
        if (got !== words[read_addr]) begin
          $error("read of %0d gave %h, model %h", read_addr, got, words[read_addr]);
          errors++;
        end
      end
    endfunction
  endclass

  generate
    if (MASKED) begin : g_masked
      kl_lib_ram_masked #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) dut (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_mask(wr_mask)
      );
    end else if (DUAL) begin : g_dual
      kl_lib_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) dut (
          .clk    (clk),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data)
      );
    end else begin : g_single
      kl_lib_ram_sp #(
          .DEPTH   (DEPTH),
          .WIDTH   (WIDTH),
          .CTRL_REG(CTRL_REG)
      ) dut (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ram_model model;
  string test_name;

  // Random word and an address in a window that moves, so reads find data
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // Whole word, one field or random bits, as the tag array writes
  function automatic logic [WIDTH-1:0] random_mask();
    logic [WIDTH-1:0] value;
    int field;
    int lsb;
    case ($urandom_range(
        2
    ))
      0: value = '1;
      1: begin
        field = 1 + $urandom_range(WIDTH < 64 ? WIDTH - 1 : 63);
        lsb   = $urandom_range(WIDTH - field);
        value = '0;
        for (int i = 0; i < field; i++) value[lsb+i] = 1'b1;
      end
      default: value = random_word();
    endcase
    return value;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr(int cycle);
    int window = (DEPTH < 32) ? DEPTH : 32;
    int base = ((cycle / 300) * 29) % DEPTH;
    return ADDR_W'((base + $urandom_range(window - 1)) % DEPTH);
  endfunction

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("tb_kl_lib_ram: test %s, %0s%0s, depth %0d, width %0d", test_name,
             MASKED ? "masked 1r1w" : DUAL ? "1r1w" : "single port",
             CTRL_REG ? " with registered control" : "", DEPTH, WIDTH);
    // Fall after time 0 so that asynchronous resets see an edge from any start state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    en = 1'b0;
    next_en = 1'b0;
    next_we = 1'b0;
    next_addr = '0;
    next_data = '0;
    we = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    addr = '0;
    rd_addr = '0;
    wr_addr = '0;
    wdata = '0;
    wr_data = '0;
    wr_mask = '1;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    // Fill every word of a masked RAM first, because a masked write keeps
    // bits that the model would not know
    if (MASKED) begin
      for (int a = 0; a < DEPTH; a++) begin
        #1;
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(a);
        wr_data = random_word();
        wr_mask = '1;
        @(posedge clk);
        model.words[a] = wr_data;
      end
      #1 wr_en = 1'b0;
      $display("tb_kl_lib_ram: %0d words filled", DEPTH);
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      #1;
      model.check((DUAL || MASKED) ? rd_data : rdata);
      model.read_pending = 0;

      // Drive one access per port
      if (DUAL || MASKED) begin
        wr_en   = ($urandom_range(99) < 50);
        wr_addr = random_addr(cycle);
        wr_data = random_word();
        wr_mask = MASKED ? random_mask() : '1;
        rd_en   = ($urandom_range(99) < 60);
        rd_addr = random_addr(cycle);
        if (rd_en && wr_en && rd_addr == wr_addr && test_name != "collide") begin
          rd_addr = ADDR_W'((rd_addr + 1) % DEPTH);
        end
        if (rd_en) begin
          model.read_pending = 1;
          model.read_addr = rd_addr;
        end
      end else begin
        ram_en = next_en;
        ram_we = next_we;
        ram_addr = next_addr;
        ram_data = next_data;
        next_en = ($urandom_range(99) < 80);
        next_we = ($urandom_range(99) < 45);
        next_addr = random_addr(cycle);
        next_data = random_word();
        if (!CTRL_REG) begin
          ram_en   = next_en;
          ram_we   = next_we;
          ram_addr = next_addr;
          ram_data = next_data;
        end
        en = next_en;
        we = next_we;
        addr = next_addr;
        wdata = ram_data;
        if (ram_en && !ram_we) begin
          model.read_pending = 1;
          model.read_addr = ram_addr;
        end
      end

      @(posedge clk);
      if (MASKED && wr_en) begin
        model.words[wr_addr] = (model.words[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
      if (DUAL && !MASKED && wr_en) model.words[wr_addr] = wr_data;
      if (!DUAL && ram_en && ram_we) model.words[ram_addr] = ram_data;
      if (cycle % 2000 == 0) begin
        $display("tb_kl_lib_ram: cycle %0d, %0d reads checked, %0d errors", cycle,
                 model.reads_checked, model.errors);
      end
    end

    #1 model.check((DUAL || MASKED) ? rd_data : rdata);
    $display("tb_kl_lib_ram: %0d reads checked", model.reads_checked);
    if (model.reads_checked < CYCLES / 4) begin
      $error("only %0d reads checked", model.reads_checked);
      model.errors++;
    end
    if (model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", model.errors);
    $finish;
  end

endmodule
