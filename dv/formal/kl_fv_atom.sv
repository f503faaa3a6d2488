// Far atomic unit against its reference

module kl_fv_atom (
    input logic        clk,
    input logic        rst_n,
    input logic        dat_atom_valid,
    input logic [63:0] dat_atom_word,
    input logic [ 3:0] dat_atom_func,
    input logic [ 1:0] dat_atom_size,
    input logic [ 2:0] dat_atom_offset,
    input logic [63:0] dat_atom_field,
    input logic [63:0] dat_atom_operand,
    input logic [63:0] dat_atom_compare,
    input logic [63:0] dat_atom_order_flip,
    input logic        atom_valid_a2,
    input logic [63:0] atom_word_a2,
    input logic [63:0] atom_old_a2,
    input logic        atom_write_a2
);

  logic        ref_defined;
  logic        ref_aligned;
  logic [63:0] ref_word;
  logic [63:0] ref_old;
  logic        ref_write;
  logic [63:0] size_ones;
  logic [63:0] size_sign;
  logic        signed_order;

  // Field bits and sign bit of the size
  assign size_ones = 64'hffff_ffff_ffff_ffff >> (64 - (8 << dat_atom_size));
  assign size_sign = 64'd1 << ((8 << dat_atom_size) - 1);
  assign signed_order = dat_atom_func == 4'd4 || dat_atom_func == 4'd5;

  kl_chk_atom_ref u_ref (
      .word    (dat_atom_word),
      .func    (dat_atom_func),
      .size    (dat_atom_size),
      .offset  (dat_atom_offset),
      .operand (dat_atom_operand),
      .compare (dat_atom_compare),
      .defined (ref_defined),
      .aligned (ref_aligned),
      .new_word(ref_word),
      .old     (ref_old),
      .write   (ref_write)
  );

  // Carry the expected outcome along the two stages
  logic [1:0] valid_q;
  logic [1:0] checked_q;
  logic [1:0] undefined_q;
  logic [1:0][63:0] word_q;
  logic [1:0][63:0] expect_word_q;
  logic [1:0][63:0] expect_old_q;
  logic [1:0] expect_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], dat_atom_valid};
    end
  end

  always_ff @(posedge clk) begin
    checked_q <= {checked_q[0], ref_defined && ref_aligned};
    undefined_q <= {undefined_q[0], !ref_defined};
    word_q <= {word_q[0], dat_atom_word};
    expect_word_q <= {expect_word_q[0], ref_word};
    expect_old_q <= {expect_old_q[0], ref_old};
    expect_write_q <= {expect_write_q[0], ref_write};
  end

  // Take the field, operands and order flip as the data array forms them
  m_atom_field :
  assume property (@(posedge clk)
    !dat_atom_valid || dat_atom_field == ((dat_atom_word >> {dat_atom_offset, 3'b000}) & size_ones));

  m_atom_operands_trimmed :
  assume property (@(posedge clk)
    !dat_atom_valid || ((dat_atom_operand | dat_atom_compare) & ~size_ones) == '0);

  m_atom_order_flip :
  assume property (@(posedge clk)
    !dat_atom_valid || dat_atom_order_flip == (signed_order ? size_sign : 64'd0));

  // Every operation leaves two cycles after it entered
  a_atom_valid :
  assert property (@(posedge clk) disable iff (!rst_n) atom_valid_a2 == valid_q[1]);

  // A defined, aligned operation gives the reference word, old value and write
  a_atom_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid_q[1] && checked_q[1]) || atom_word_a2 == expect_word_q[1]);

  a_atom_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid_q[1] && checked_q[1]) || atom_old_a2 == expect_old_q[1]);

  a_atom_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid_q[1] && checked_q[1]) || atom_write_a2 == expect_write_q[1]);

  // An undefined operation writes nothing and keeps the word, at any offset
  a_atom_undefined :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(valid_q[1] && undefined_q[1]) || (!atom_write_a2 && atom_word_a2 == word_q[1]));

endmodule
