// Far atomic unit checker

module kl_chk_atom (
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

  // Every operation leaves two cycles after it entered, and nothing else does
  a_atom_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dat_atom_valid |-> ##2 atom_valid_a2)
  else $error("kl_chk_atom: operation lost in %m");

  // The data array hands over the field aligned and trimmed to the size
  a_atom_field :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_atom_valid |-> dat_atom_field == ((dat_atom_word >> {dat_atom_offset, 3'b000}) & size_ones))
  else
    $error(
        "kl_chk_atom: field %h does not match word %h at offset %0d size %0d in %m",
        dat_atom_field,
        dat_atom_word,
        dat_atom_offset,
        dat_atom_size
    );

  a_atom_operands_trimmed :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_atom_valid |-> ((dat_atom_operand | dat_atom_compare) & ~size_ones) == '0)
  else
    $error(
        "kl_chk_atom: operand %h or compare %h wider than size %0d in %m",
        dat_atom_operand,
        dat_atom_compare,
        dat_atom_size
    );

  // Only a signed order flips, and only the sign bit of the size
  a_atom_order_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
    dat_atom_valid |-> dat_atom_order_flip == (signed_order ? size_sign : 64'd0))
  else
    $error(
        "kl_chk_atom: order flip %h for func %0d size %0d in %m",
        dat_atom_order_flip,
        dat_atom_func,
        dat_atom_size
    );

  a_atom_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) !dat_atom_valid |-> ##2 !atom_valid_a2)
  else $error("kl_chk_atom: result without an operation in %m");

  // A defined, aligned operation gives the reference word, old value and write
  a_atom_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_atom_valid && ref_defined && ref_aligned) |-> ##2 atom_word_a2 == $past(
      ref_word, 2
  ))
  else
    $error(
        "kl_chk_atom: new word %h, expected %h in %m", $sampled(atom_word_a2), $past(ref_word, 2)
    );

  a_atom_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_atom_valid && ref_defined && ref_aligned) |-> ##2 atom_old_a2 == $past(
      ref_old, 2
  ))
  else
    $error(
        "kl_chk_atom: old value %h, expected %h in %m", $sampled(atom_old_a2), $past(ref_old, 2)
    );

  a_atom_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_atom_valid && ref_defined && ref_aligned) |-> ##2 atom_write_a2 == $past(
      ref_write, 2
  ))
  else
    $error(
        "kl_chk_atom: write flag %0b, expected %0b in %m",
        $sampled(
            atom_write_a2
        ),
        $past(
            ref_write, 2
        )
    );

  // An undefined operation writes nothing and keeps the word, at any offset
  a_atom_undefined :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dat_atom_valid && !ref_defined) |-> ##2 (!atom_write_a2 && atom_word_a2 == $past(
      dat_atom_word, 2
  )))
  else $error("kl_chk_atom: undefined operation changed the word in %m");

  a_atom_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(atom_valid_a2))
  else $error("kl_chk_atom: unknown valid in %m");

endmodule

bind kl_atom kl_chk_atom u_chk_atom (
    .clk                (clk),
    .rst_n              (rst_n),
    .dat_atom_valid     (dat_atom_valid),
    .dat_atom_word      (dat_atom_word),
    .dat_atom_func      (dat_atom_func),
    .dat_atom_size      (dat_atom_size),
    .dat_atom_offset    (dat_atom_offset),
    .dat_atom_field     (dat_atom_field),
    .dat_atom_operand   (dat_atom_operand),
    .dat_atom_compare   (dat_atom_compare),
    .dat_atom_order_flip(dat_atom_order_flip),
    .atom_valid_a2      (atom_valid_a2),
    .atom_word_a2       (atom_word_a2),
    .atom_old_a2        (atom_old_a2),
    .atom_write_a2      (atom_write_a2)
);
