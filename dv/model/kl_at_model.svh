// Far atomic operations

function automatic string kl_at_name(int func);
  case (func)
    int'(AT_ADD): return "ADD";
    int'(AT_CLR): return "CLR";
    int'(AT_SET): return "SET";
    int'(AT_EOR): return "EOR";
    int'(AT_SMAX): return "SMAX";
    int'(AT_SMIN): return "SMIN";
    int'(AT_UMAX): return "UMAX";
    int'(AT_UMIN): return "UMIN";
    int'(AT_SWAP): return "SWAP";
    int'(AT_CAS): return "CAS";
    default: return $sformatf("FUNC%0d", func);
  endcase
endfunction

// Fields of an AT_DATA payload
typedef struct {
  int func;
  int size;
  int offset;
  bit [63:0] operand;
  bit [63:0] compare;
} kl_at_op_t;

// Unpack an AT_DATA payload from the data field of its beat
function automatic kl_at_op_t kl_unpack_at(bit [MSG_DATA_W-1:0] d);
  kl_at_op_t op;
  op.operand = d[AT_OPND_LSB+:AT_OPND_W];
  op.compare = d[AT_CMP_LSB+:AT_OPND_W];
  op.func = d[AT_FUNC_LSB+:AT_FUNC_W];
  op.size = d[AT_SIZE_LSB+:AT_SIZE_W];
  op.offset = d[AT_OFFSET_LSB+:AT_OFFSET_W];
  return op;
endfunction

function automatic string kl_at_text(kl_at_op_t op);
  return $sformatf("%s size %0d offset %0d operand %h compare %h", kl_at_name(op.func),
                   1 << op.size, op.offset, op.operand, op.compare);
endfunction

// Result of one atomic on the word it addresses
typedef struct {
  bit valid_op;
  bit [63:0] old_value;
  bit [63:0] new_value;
  bit writes;
} kl_at_result_t;


// Natural alignment and a defined operation
function automatic bit kl_at_legal(int func, int size, int offset);
  if (func < 0 || func > int'(AT_FUNC_LAST)) return 0;
  if (size < 0 || size > 3 || offset < 0 || offset > 63) return 0;
  return (offset % (1 << size)) == 0;
endfunction

// Low w bits of a value, w = 8 << size
function automatic bit [63:0] kl_at_trunc(bit [63:0] value, int size);
  int bits;
  bits = 8 << size;
  if (bits >= 64) return value;
  return value & ((64'd1 << bits) - 1);
endfunction

// Two's-complement value of the low w bits
function automatic longint kl_at_signed(bit [63:0] value, int size);
  int bits;
  bit [63:0] low;
  bits = 8 << size;
  low  = kl_at_trunc(value, size);
  if (bits >= 64) return longint'(low);
  if (low[bits-1]) return longint'(low) - (longint'(1) << bits);
  return longint'(low);
endfunction

// Perform one operation on the little-endian value at a byte offset of a line
function automatic kl_at_result_t kl_at_apply(bit [511:0] line_value, int func, int size,
                                              int offset, bit [63:0] operand,
                                              bit [63:0] compare);
  kl_at_result_t result;
  bit [63:0] old_value;
  bit [63:0] opnd;
  bit [63:0] cmp;
  bit [63:0] sum;
  result.valid_op = kl_at_legal(func, size, offset);
  result.old_value = '0;
  result.new_value = '0;
  result.writes = 0;
  if (!result.valid_op) return result;

  // Gather the old bytes, lowest first
  old_value = '0;
  for (int b = 0; b < (1 << size); b++) old_value[b*8+:8] = line_value[(offset+b)*8+:8];
  opnd = kl_at_trunc(operand, size);
  cmp = kl_at_trunc(compare, size);
  result.old_value = old_value;

  result.writes = 1;
  case (func)
    int'(AT_ADD): begin
      sum = old_value + opnd;
      result.new_value = kl_at_trunc(sum, size);
    end
    int'(AT_CLR): result.new_value = old_value & ~opnd;
    int'(AT_SET): result.new_value = old_value | opnd;
    int'(AT_EOR): result.new_value = old_value ^ opnd;
    int'(AT_SMAX):
    result.new_value = (kl_at_signed(opnd, size) > kl_at_signed(old_value, size)) ? opnd : old_value;
    int'(AT_SMIN):
    result.new_value = (kl_at_signed(opnd, size) < kl_at_signed(old_value, size)) ? opnd : old_value;
    int'(AT_UMAX): result.new_value = (opnd > old_value) ? opnd : old_value;
    int'(AT_UMIN): result.new_value = (opnd < old_value) ? opnd : old_value;
    int'(AT_SWAP): result.new_value = opnd;
    default: begin
      // CAS writes only on a match
      result.writes = (old_value == cmp);
      result.new_value = result.writes ? opnd : old_value;
    end
  endcase
  result.new_value = kl_at_trunc(result.new_value, size);
  return result;
endfunction

// Line with the new bytes of an atomic in place
function automatic bit [511:0] kl_at_merge(bit [511:0] line_value, int size, int offset,
                                           bit [63:0] new_value);
  bit [511:0] merged;
  merged = line_value;
  for (int b = 0; b < (1 << size); b++) merged[(offset+b)*8+:8] = new_value[b*8+:8];
  return merged;
endfunction
