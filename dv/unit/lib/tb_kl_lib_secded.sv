// SECDED encoder and decoder unit testbench

`timescale 1ns / 1ps

module tb_kl_lib_secded;

  parameter DATA_W = 64;
  parameter CHECK_W = 8;
  parameter WORDS = 3000;

  `include "kl_lib_secded.vh"

  localparam HAM_W = CHECK_W - 1;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_check;
  logic [ DATA_W-1:0] data_fixed;
  logic [CHECK_W-1:0] check_fixed;
  logic               err_single;
  logic               err_double;
  logic [CHECK_W-1:0] syndrome;

  // Reference code built position by position
  class secded_model;
    int data_pos[DATA_W];
    int max_pos;

    function new();
      int pos = 1;
      for (int i = 0; i < DATA_W; i++) begin
        pos++;
        while ((pos & (pos - 1)) == 0) pos++;
        data_pos[i] = pos;
      end
      max_pos = data_pos[DATA_W-1];
    endfunction

    // Hamming bits are the XOR of the positions of the set data bits
    function logic [CHECK_W-1:0] encode(logic [DATA_W-1:0] data);
      logic [HAM_W-1:0] ham = '0;
      for (int i = 0; i < DATA_W; i++) if (data[i]) ham ^= HAM_W'(data_pos[i]);
      return {^data ^ ^ham, ham};
    endfunction

    function logic [HAM_W-1:0] position_syndrome(logic [DATA_W-1:0] data,
                                                 logic [CHECK_W-1:0] check);
      logic [HAM_W-1:0] syn = '0;
      for (int i = 0; i < DATA_W; i++) if (data[i]) syn ^= HAM_W'(data_pos[i]);
      for (int j = 0; j < HAM_W; j++) if (check[j]) syn ^= HAM_W'(1 << j);
      return syn;
    endfunction
  endclass

  kl_lib_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  kl_lib_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data       (dec_data),
      .check      (dec_check),
      .data_fixed (data_fixed),
      .check_fixed(check_fixed),
      .err_single (err_single),
      .err_double (err_double),
      .syndrome   (syndrome)
  );

  secded_model model;
  int errors;
  int singles;
  int doubles;
  int poisoned;
  int triples_single;

  // Random data word, with all-zero and all-one words mixed in
  function automatic logic [DATA_W-1:0] random_data(int n);
    logic [DATA_W-1:0] value;
    if (n == 0) return '0;
    if (n == 1) return '1;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // Decode a word with the given bits of the codeword flipped
  task automatic decode(logic [DATA_W-1:0] data, logic [CHECK_W-1:0] check,
                        logic [DATA_W+CHECK_W-1:0] flips);
    logic [CHECK_W-1:0] expected;
    {dec_check, dec_data} = {check, data} ^ flips;
    #1;
    expected = {^{dec_data, dec_check}, model.position_syndrome(dec_data, dec_check)};
    if (syndrome !== expected) begin
      $error("syndrome %h, model %h, for flips %h", syndrome, expected, flips);
      errors++;
    end
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [CHECK_W-1:0] check;
    logic [DATA_W+CHECK_W-1:0] flips;
    int first;
    int second;
    int third;
    int syn_pos;
    logic in_range;

    model = new();
    $display("tb_kl_lib_secded: data %0d bits, check %0d bits, %0d words", DATA_W, CHECK_W, WORDS);

    for (int n = 0; n < WORDS; n++) begin
      data = random_data(n);
      enc_data = data;
      #1;
      check = model.encode(data);
      if (enc_check !== check) begin
        $error("encode %h gave %h, model %h", data, enc_check, check);
        errors++;
      end

      // Clean word
      decode(data, check, '0);
      if (err_single || err_double || data_fixed !== data || syndrome !== '0) begin
        $error("clean word %h flagged single %0b double %0b", data, err_single, err_double);
        errors++;
      end

      // One flipped bit anywhere in the codeword
      first = $urandom_range(DATA_W + CHECK_W - 1);
      flips = '0;
      flips[first] = 1'b1;
      decode(data, check, flips);
      singles++;
      if (!err_single || err_double || data_fixed !== data || check_fixed !== check) begin
        $error("single flip of bit %0d in %h: single %0b double %0b fixed %h", first, data,
               err_single, err_double, data_fixed);
        errors++;
      end
      // Two flipped bits
      second = $urandom_range(DATA_W + CHECK_W - 2);
      if (second >= first) second++;
      flips[second] = 1'b1;
      decode(data, check, flips);
      doubles++;
      if (err_single || !err_double) begin
        $error("double flip of bits %0d and %0d in %h: single %0b double %0b", first, second, data,
               err_single, err_double);
        errors++;
      end

      // Three flipped bits look like one unless the syndrome is out of range
      do third = $urandom_range(DATA_W + CHECK_W - 1); while (third == first || third == second);
      flips[third] = 1'b1;
      decode(data, check, flips);
      syn_pos  = model.position_syndrome(dec_data, dec_check);
      in_range = (syn_pos <= model.max_pos) || ((syn_pos & (syn_pos - 1)) == 0);
      if (in_range) triples_single++;
      if (err_single !== in_range || err_double !== !in_range) begin
        $error("triple flip in %h: syndrome %0d, single %0b double %0b", data, syn_pos, err_single,
               err_double);
        errors++;
      end

      // Poisoned word
      if (DATA_W == 64 && CHECK_W == 8) begin
        decode(data, check ^ SECDED_POISON_CHECK_64[CHECK_W-1:0], '0);
        poisoned++;
        if (err_single || !err_double) begin
          $error("poisoned word %h decoded single %0b double %0b", data, err_single, err_double);
          errors++;
        end
      end

      if (n % 1000 == 0) $display("tb_kl_lib_secded: word %0d, %0d errors", n, errors);
    end

    $display("tb_kl_lib_secded: %0d single, %0d double and %0d poisoned words checked", singles,
             doubles, poisoned);
    $display("tb_kl_lib_secded: %0d of the triple flips alias a single flip", triples_single);
    if (DATA_W == 64 && CHECK_W == 8 && poisoned != WORDS) errors++;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
