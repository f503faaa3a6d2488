// Far atomic reference

module kl_chk_atom_ref (
    input  logic [63:0] word,
    input  logic [ 3:0] func,
    input  logic [ 1:0] size,
    input  logic [ 2:0] offset,
    input  logic [63:0] operand,
    input  logic [63:0] compare,
    output logic        defined,
    output logic        aligned,
    output logic [63:0] new_word,
    output logic [63:0] old,
    output logic        write
);

  logic [3:0][63:0] new_at;
  logic [3:0][63:0] old_at;
  logic [3:0]       write_at;

  // Run the operation at each width on the value at the offset
  for (genvar g = 0; g < 4; g++) begin : g_width
    localparam int W = 8 << g;
    localparam int SLOTS = 64 / W;

    logic [$clog2(SLOTS+1)-1:0] slot;
    logic [W-1:0] value;
    logic [W-1:0] arg;
    logic [W-1:0] cmp;
    logic [W-1:0] r;
    logic w;

    assign slot  = offset / (W / 8);
    assign value = word[slot*W+:W];
    assign arg   = operand[W-1:0];
    assign cmp   = compare[W-1:0];

    always_comb begin
      w = 1'b1;
      case (func)
        4'd0: r = value + arg;
        4'd1: r = value & ~arg;
        4'd2: r = value | arg;
        4'd3: r = value ^ arg;
        4'd4: r = ($signed(value) > $signed(arg)) ? value : arg;
        4'd5: r = ($signed(value) < $signed(arg)) ? value : arg;
        4'd6: r = (value > arg) ? value : arg;
        4'd7: r = (value < arg) ? value : arg;
        4'd8: r = arg;
        4'd9: begin
          w = value == cmp;
          r = w ? arg : value;
        end
        default: begin
          w = 1'b0;
          r = value;
        end
      endcase
    end

    // Put the result back over the old bytes
    always_comb begin
      new_at[g] = word;
      new_at[g][slot*W+:W] = r;
    end

    assign old_at[g]   = 64'(value);
    assign write_at[g] = w;
  end

  // Pick the width of the request
  assign defined  = func <= 4'd9;
  assign aligned  = (offset & ((3'd1 << size) - 3'd1)) == 3'd0;
  assign new_word = new_at[size];
  assign old      = old_at[size];
  assign write    = write_at[size];

endmodule
