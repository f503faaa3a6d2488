// Far atomic model on 64-bit integers

function automatic void atom_model(input logic [63:0] word, input logic [3:0] func,
                                   input logic [1:0] size, input logic [2:0] offset,
                                   input logic [63:0] operand, input logic [63:0] compare,
                                   output logic [63:0] new_word, output logic [63:0] old,
                                   output bit write);
  int bits = 8 << size;
  int shift = 8 * offset;
  longint unsigned mask = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
  longint unsigned value = (word >> shift) & mask;
  longint unsigned arg = operand & mask;
  longint unsigned cmp = compare & mask;
  longint signed_value = longint'(value << (64 - bits)) >>> (64 - bits);
  longint signed_arg = longint'(arg << (64 - bits)) >>> (64 - bits);
  longint unsigned result;
  write = 1'b1;
  case (func)
    4'd0: result = (value + arg) & mask;
    4'd1: result = value & ~arg;
    4'd2: result = value | arg;
    4'd3: result = value ^ arg;
    4'd4: result = (signed_value >= signed_arg) ? value : arg;
    4'd5: result = (signed_value <= signed_arg) ? value : arg;
    4'd6: result = (value >= arg) ? value : arg;
    4'd7: result = (value <= arg) ? value : arg;
    4'd8: result = arg;
    4'd9: begin
      write  = value == cmp;
      result = write ? arg : value;
    end
    default: begin
      write  = 1'b0;
      result = value;
    end
  endcase
  new_word = (word & ~(mask << shift)) | (result << shift);
  old = value;
endfunction
