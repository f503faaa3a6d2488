// Far atomic unit

module kl_atom #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    dat_atom_valid,
    dat_atom_word,
    dat_atom_func,
    dat_atom_size,
    dat_atom_offset,
    dat_atom_field,
    dat_atom_operand,
    dat_atom_compare,
    atom_valid_a2,
    atom_word_a2,
    atom_old_a2,
    atom_write_a2
);

  `include "kl_msg.vh"

  localparam WORD_W = AT_OPND_W;
  localparam BYTE_W = 3;

  // Carries of the add and the compare come from a parallel prefix written
  // out as logic, because synthesis turned the adders it chose into ripple
  // chains that missed the clock inside the data array
  localparam PREFIX_LEVELS = 6;

  input wire clk;
  input wire rst_n;
  input wire dat_atom_valid;
  input wire [WORD_W-1:0] dat_atom_word;
  input wire [AT_FUNC_W-1:0] dat_atom_func;
  input wire [AT_SIZE_W-1:0] dat_atom_size;
  input wire [BYTE_W-1:0] dat_atom_offset;
  input wire [WORD_W-1:0] dat_atom_field;
  input wire [WORD_W-1:0] dat_atom_operand;
  input wire [WORD_W-1:0] dat_atom_compare;
  output reg atom_valid_a2;
  output reg [WORD_W-1:0] atom_word_a2;
  output reg [WORD_W-1:0] atom_old_a2;
  output reg atom_write_a2;

  // Stage 1 inputs
  reg [WORD_W-1:0] size_mask;
  reg [WORD_W-1:0] sign_mask;
  wire [WORD_W-1:0] old_field;
  wire [WORD_W-1:0] operand_field;
  wire [WORD_W-1:0] compare_field;
  wire [WORD_W-1:0] order_flip;
  wire [WORD_W-1:0] order_old;
  wire [WORD_W-1:0] order_operand;
  wire signed_order;
  wire [WORD_W:0] sum_carry;
  wire [WORD_W:0] order_carry;
  wire [WORD_W-1:0] sum;
  wire less;

  // Stage 1 registers
  reg valid_a1;
  reg [WORD_W-1:0] word_a1;
  reg [WORD_W-1:0] old_a1;
  reg [WORD_W-1:0] operand_a1;
  reg [WORD_W-1:0] sum_a1;
  reg [WORD_W-1:0] mask_a1;
  reg [AT_FUNC_W-1:0] func_a1;
  reg [BYTE_W-1:0] offset_a1;
  reg less_a1;
  reg equal_a1;

  // Stage 2
  reg [WORD_W-1:0] result;
  reg write;
  wire [WORD_W-1:0] place_mask;
  wire [WORD_W-1:0] place_result;

  // Carry into every bit of x + y + carry_in, and the carry out on top
  function [WORD_W:0] prefix_carry;
    input [WORD_W-1:0] x;
    input [WORD_W-1:0] y;
    input carry_in;
    reg [WORD_W-1:0] generate_bits;
    reg [WORD_W-1:0] propagate_bits;
    integer level;
    integer i;
    begin
      generate_bits = x & y;
      propagate_bits = x ^ y;
      generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
      for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin
        for (i = WORD_W - 1; i >= (1 << level); i = i - 1) begin
          generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-(1<<level)]);
          propagate_bits[i] = propagate_bits[i] & propagate_bits[i-(1<<level)];
        end
      end
      prefix_carry = {generate_bits, carry_in};
    end
  endfunction

  // Decode the size into a field mask and its sign bit
  always @(*) begin
    case (dat_atom_size)
      2'd0: begin
        size_mask = 64'h0000_0000_0000_00ff;
        sign_mask = 64'h0000_0000_0000_0080;
      end
      2'd1: begin
        size_mask = 64'h0000_0000_0000_ffff;
        sign_mask = 64'h0000_0000_0000_8000;
      end
      2'd2: begin
        size_mask = 64'h0000_0000_ffff_ffff;
        sign_mask = 64'h0000_0000_8000_0000;
      end
      default: begin
        size_mask = 64'hffff_ffff_ffff_ffff;
        sign_mask = 64'h8000_0000_0000_0000;
      end
    endcase
  end

  // Trim the old value and the operands to the size. The data array aligns
  // the old value a stage ahead, because the offset shift in front of the
  // adder missed the clock.
  assign old_field = dat_atom_field & size_mask;
  assign operand_field = dat_atom_operand & size_mask;
  assign compare_field = dat_atom_compare & size_mask;

  // Flipping the sign bit of both sides turns the signed order into the
  // unsigned one, so one comparator serves both kinds
  assign signed_order = (dat_atom_func == AT_SMAX) | (dat_atom_func == AT_SMIN);
  assign order_flip = signed_order ? sign_mask : {WORD_W{1'b0}};
  assign order_old = old_field ^ order_flip;
  assign order_operand = operand_field ^ order_flip;

  // Add, and compare by subtracting, with prefix carries
  assign sum_carry = prefix_carry(old_field, operand_field, 1'b0);
  assign order_carry = prefix_carry(order_old, ~order_operand, 1'b1);
  assign sum = old_field ^ operand_field ^ sum_carry[WORD_W-1:0];
  assign less = ~order_carry[WORD_W];
  wire unused_carry = ^{sum_carry[WORD_W], order_carry[WORD_W-1:0]};

  // Register stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a1 <= 1'b0;
    end else begin
      valid_a1 <= dat_atom_valid;
    end
  end

  always @(posedge clk) begin
    word_a1 <= dat_atom_word;
    old_a1 <= old_field;
    operand_a1 <= operand_field;
    sum_a1 <= sum;
    mask_a1 <= size_mask;
    func_a1 <= dat_atom_func;
    offset_a1 <= dat_atom_offset;
    less_a1 <= less;
    equal_a1 <= old_field == compare_field;
  end

  // Choose the result. Undefined operations keep the old value and write
  // nothing.
  always @(*) begin
    write = 1'b1;
    case (func_a1)
      AT_ADD: result = sum_a1;
      AT_CLR: result = old_a1 & ~operand_a1;
      AT_SET: result = old_a1 | operand_a1;
      AT_EOR: result = old_a1 ^ operand_a1;
      AT_SMAX, AT_UMAX: result = less_a1 ? operand_a1 : old_a1;
      AT_SMIN, AT_UMIN: result = less_a1 ? old_a1 : operand_a1;
      AT_SWAP: result = operand_a1;
      AT_CAS: begin
        result = equal_a1 ? operand_a1 : old_a1;
        write  = equal_a1;
      end
      default: begin
        result = old_a1;
        write  = 1'b0;
      end
    endcase
  end

  // Place the new bytes into the word
  assign place_mask   = mask_a1 << {offset_a1, 3'b000};
  assign place_result = (result & mask_a1) << {offset_a1, 3'b000};

  // Register stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_valid_a2 <= 1'b0;
    end else begin
      atom_valid_a2 <= valid_a1;
    end
  end

  always @(posedge clk) begin
    atom_word_a2  <= (word_a1 & ~place_mask) | place_result;
    atom_old_a2   <= old_a1;
    atom_write_a2 <= write;
  end

endmodule
