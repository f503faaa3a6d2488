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
    dat_atom_order_flip,
    atom_valid_a2,
    atom_word_a2,
    atom_old_a2,
    atom_write_a2
);

  `include "kl_msg.vh"
  `include "kl_atom_fn.vh"

  localparam WORD_W = AT_OPND_W;
  localparam BYTE_W = 3;
  localparam HALF_W = WORD_W / 2;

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
  input wire [WORD_W-1:0] dat_atom_order_flip;
  output reg atom_valid_a2;
  output reg [WORD_W-1:0] atom_word_a2;
  output reg [WORD_W-1:0] atom_old_a2;
  output reg atom_write_a2;

  // Stage 1 inputs
  wire [WORD_W-1:0] size_mask = atom_size_mask(dat_atom_size);
  wire [WORD_W-1:0] order_old;
  wire [WORD_W-1:0] order_operand;
  wire [HALF_W:0] sum_low;
  wire [HALF_W-1:0] sum_high;
  wire [HALF_W-1:0] sum_high_plus_one;

  // Stage 1 registers
  reg valid_a1;
  reg [WORD_W-1:0] word_a1;
  reg [WORD_W-1:0] old_a1;
  reg [WORD_W-1:0] operand_a1;
  reg [HALF_W-1:0] sum_low_a1;
  reg carry_low_a1;
  reg [HALF_W-1:0] sum_high_a1;
  reg [HALF_W-1:0] sum_high_plus_one_a1;
  reg [WORD_W-1:0] mask_a1;
  reg [AT_FUNC_W-1:0] func_a1;
  reg [BYTE_W-1:0] offset_a1;
  reg less_high_a1;
  reg equal_high_a1;
  reg less_low_a1;
  reg equal_a1;

  // Stage 2
  wire [WORD_W-1:0] sum_a1;
  wire less_a1;
  reg [WORD_W-1:0] result;
  reg write;
  wire [WORD_W-1:0] place_mask;
  wire [WORD_W-1:0] place_result;

  // Flip the sign bit of both sides of a signed order, which turns it into
  // the unsigned one, so one comparator serves both kinds. The data array
  // trims the field and both operands to the size and picks the sign bit a
  // stage ahead, because the size decode in front of the adder missed the
  // clock.
  assign order_old = dat_atom_field ^ dat_atom_order_flip;
  assign order_operand = dat_atom_operand ^ dat_atom_order_flip;

  // Add the two halves apart, the upper one for both carries from the lower,
  // and join them in stage 2, as for the order compare below. Synthesis
  // builds every add as a ripple chain of full adders, and a 32-bit chain
  // alone takes about 2 ns of the cycle at the slow corner.
  assign sum_low = {1'b0, dat_atom_field[HALF_W-1:0]} + {1'b0, dat_atom_operand[HALF_W-1:0]};
  assign sum_high = dat_atom_field[WORD_W-1:HALF_W] + dat_atom_operand[WORD_W-1:HALF_W];
  assign sum_high_plus_one = dat_atom_field[WORD_W-1:HALF_W] +
      dat_atom_operand[WORD_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, 1'b1};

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
    old_a1 <= dat_atom_field;
    operand_a1 <= dat_atom_operand;
    sum_low_a1 <= sum_low[HALF_W-1:0];
    carry_low_a1 <= sum_low[HALF_W];
    sum_high_a1 <= sum_high;
    sum_high_plus_one_a1 <= sum_high_plus_one;
    mask_a1 <= size_mask;
    func_a1 <= dat_atom_func;
    offset_a1 <= dat_atom_offset;
    less_high_a1 <= order_old[WORD_W-1:HALF_W] < order_operand[WORD_W-1:HALF_W];
    equal_high_a1 <= order_old[WORD_W-1:HALF_W] == order_operand[WORD_W-1:HALF_W];
    less_low_a1 <= order_old[HALF_W-1:0] < order_operand[HALF_W-1:0];
    equal_a1 <= dat_atom_field == dat_atom_compare;
  end

  // Join the halves of the sum and of the order compare
  assign sum_a1  = {carry_low_a1 ? sum_high_plus_one_a1 : sum_high_a1, sum_low_a1};
  assign less_a1 = less_high_a1 | (equal_high_a1 & less_low_a1);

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
