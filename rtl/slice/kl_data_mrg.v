// Data array merge slot

module kl_data_mrg #(
    parameter NUM_SLICES = 8,
    parameter NUM_SETS   = 2048,
    parameter NUM_WAYS   = 16,
    parameter NUM_CORES  = 16
) (
    clk,
    rst_n,
    trk_mrg_valid,
    trk_mrg_set,
    trk_mrg_way,
    trk_mrg_trk,
    trk_mrg_full,
    trk_mrg_strb,
    trk_mrg_data,
    trk_mrg_atomic,
    trk_mrg_at,
    trk_mrg_dirty,
    dat_mrg_ready,
    dat_mrg_done_valid,
    dat_mrg_done_trk,
    dat_mrg_done_wrote,
    dat_mrg_done_refetch,
    dat_mrg_done_at_err,
    dat_mrg_done_old,
    hit_read_valid,
    read_any,
    read_bank,
    rd_mrg_d3,
    fixed_d3,
    rd_mrg_d4,
    rsp_data_d4,
    double_d4,
    mrg_read,
    mrg_write,
    mrg_direct,
    mrg_hold,
    mrg_wait,
    mrg_set,
    mrg_way,
    mrg_trk,
    mrg_wr_code
);

  `include "kl_params.vh"
  `include "kl_msg.vh"
  `include "kl_atom_fn.vh"
  `include "kl_tag_defs.vh"
  `include "kl_slice_defs.vh"

  localparam WORDS = 8;
  localparam WORD_DATA_W = 64;
  localparam WORD_CHECK_W = 8;
  localparam WORD_W = WORD_DATA_W + WORD_CHECK_W;
  localparam CODE_W = WORDS * WORD_W;
  localparam WORD_SEL_W = 3;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] STARVE_LIMIT = 4'd8;

  // Slot states
  localparam MS_W = 3;
  localparam [MS_W-1:0] MS_IDLE = 3'd0;
  localparam [MS_W-1:0] MS_READ = 3'd1;
  localparam [MS_W-1:0] MS_WAIT = 3'd2;
  localparam [MS_W-1:0] MS_WRITE = 3'd3;
  localparam [MS_W-1:0] MS_ATOM = 3'd4;

  // Inverting the two lowest check bits gives a Hamming syndrome of 3 with
  // even overall parity, which the decoder always reports as a double error
  localparam [WORD_CHECK_W-1:0] POISON = 8'h03;

  input wire clk;
  input wire rst_n;
  input wire trk_mrg_valid;
  input wire [SET_W-1:0] trk_mrg_set;
  input wire [WAY_W-1:0] trk_mrg_way;
  input wire [TRK_W-1:0] trk_mrg_trk;
  input wire trk_mrg_full;
  input wire [LINE_BYTES-1:0] trk_mrg_strb;
  input wire [LINE_BITS-1:0] trk_mrg_data;
  input wire trk_mrg_atomic;
  input wire [AT_W-1:0] trk_mrg_at;
  input wire trk_mrg_dirty;
  output wire dat_mrg_ready;
  output reg dat_mrg_done_valid;
  output reg [TRK_W-1:0] dat_mrg_done_trk;
  output reg dat_mrg_done_wrote;
  output reg dat_mrg_done_refetch;
  output reg dat_mrg_done_at_err;
  output reg [AT_OPND_W-1:0] dat_mrg_done_old;
  input wire hit_read_valid;
  input wire read_any;
  input wire [DATA_BANK_W-1:0] read_bank;
  input wire rd_mrg_d3;
  input wire [LINE_BITS-1:0] fixed_d3;
  input wire rd_mrg_d4;
  input wire [LINE_BITS-1:0] rsp_data_d4;
  input wire [WORDS-1:0] double_d4;
  output wire mrg_read;
  output wire mrg_write;
  output wire mrg_direct;
  output wire mrg_hold;
  output reg [WAIT_W-1:0] mrg_wait;
  output reg [SET_W-1:0] mrg_set;
  output reg [WAY_W-1:0] mrg_way;
  output reg [TRK_W-1:0] mrg_trk;
  output wire [CODE_W-1:0] mrg_wr_code;

  reg [MS_W-1:0] mrg_state;
  reg [LINE_BYTES-1:0] mrg_strb;
  reg [LINE_BITS-1:0] mrg_data;
  reg [CODE_W-1:0] mrg_code;
  reg mrg_atomic;
  reg mrg_dirty;
  reg [AT_W-1:0] mrg_at;
  wire [DATA_BANK_W-1:0] mrg_bank = mrg_set[DATA_BANK_W-1:0];
  wire mrg_load = trk_mrg_valid & dat_mrg_ready;
  wire [LINE_BITS-1:0] mrg_line_d4;
  wire [WORDS*WORD_CHECK_W-1:0] mrg_check_in;
  wire [WORDS*WORD_CHECK_W-1:0] mrg_check_d4;
  wire [WORDS-1:0] mrg_poison_d4;
  wire [CODE_W-1:0] mrg_code_next;

  // Operation fields of an atomic
  wire [WORD_SEL_W-1:0] at_word = mrg_at[AT_OFFSET_LSB+WORD_SEL_W+:WORD_SEL_W];
  wire [WORD_SEL_W-1:0] at_byte = mrg_at[AT_OFFSET_LSB+:WORD_SEL_W];
  wire [AT_FUNC_W-1:0] at_func = mrg_at[AT_FUNC_LSB+:AT_FUNC_W];
  wire [AT_SIZE_W-1:0] at_size = mrg_at[AT_SIZE_LSB+:AT_SIZE_W];
  wire [AT_OPND_W-1:0] at_operand = mrg_at[AT_OPND_LSB+:AT_OPND_W];
  wire [AT_OPND_W-1:0] at_compare = mrg_at[AT_CMP_LSB+:AT_OPND_W];

  // Atomic unit
  wire [WORD_DATA_W-1:0] at_size_mask = atom_size_mask(at_size);
  wire [WORD_DATA_W-1:0] at_sign_mask = atom_sign_mask(at_size);
  wire at_signed = (at_func == AT_SMAX) | (at_func == AT_SMIN);
  reg [WORD_DATA_W-1:0] atom_old_d4;
  reg [WORD_DATA_W-1:0] atom_field_d4;
  reg [WORD_DATA_W-1:0] atom_operand_d4;
  reg [WORD_DATA_W-1:0] atom_compare_d4;
  reg [WORD_DATA_W-1:0] atom_order_flip_d4;
  reg [WORD_SEL_W-1:0] atom_byte_d4;
  reg [AT_SIZE_W-1:0] atom_size_d4;
  reg [AT_FUNC_W-1:0] atom_func_d4;
  wire atom_start;
  wire atom_valid_a2;
  wire [WORD_DATA_W-1:0] atom_word_a2;
  wire [WORD_DATA_W-1:0] atom_old_a2;
  wire atom_write_a2;
  wire [WORD_CHECK_W-1:0] atom_check;
  wire atom_done = (mrg_state == MS_ATOM) & atom_valid_a2;

  // Outcomes of the old line at D4
  wire refetch_d4;
  wire at_err_d4;
  wire mrg_finish;

  genvar k;

  // A line with an uncorrectable word and no dirty data is fetched again
  // from memory, so nothing is written. An atomic whose own word is
  // uncorrectable in a dirty line leaves the word poisoned.
  assign refetch_d4 = rd_mrg_d4 & (|double_d4) & ~mrg_dirty;
  assign at_err_d4 = rd_mrg_d4 & mrg_atomic & mrg_dirty & double_d4[at_word];
  assign atom_start = rd_mrg_d4 & mrg_atomic & ~refetch_d4 & ~at_err_d4;
  assign mrg_finish = refetch_d4 | at_err_d4 | (atom_done & ~atom_write_a2);

  // Take the read slot after the P4 hit read, and the write slot when the
  // read leaves the bank free. A whole line that finds its bank free is
  // written as it arrives. The merge bank takes no other write from its
  // read to its write.
  assign mrg_read = (mrg_state == MS_READ) & ~hit_read_valid;
  assign mrg_direct = trk_mrg_valid & trk_mrg_full & ~trk_mrg_atomic & (mrg_state == MS_IDLE) &
      ~(read_any & (read_bank == trk_mrg_set[DATA_BANK_W-1:0]));
  assign mrg_write = ((mrg_state == MS_WRITE) | (atom_done & atom_write_a2)) &
      ~(read_any & (read_bank == mrg_bank));
  assign mrg_hold = (mrg_state == MS_WAIT) | (mrg_state == MS_ATOM) |
      ((mrg_state == MS_WRITE) & ~(&mrg_strb));
  assign dat_mrg_ready = (mrg_state == MS_IDLE);

  // Merge the device bytes over the old line at D4. An atomic loads no
  // strobes, so its old line passes whole.
  generate
    for (k = 0; k < LINE_BYTES; k = k + 1) begin : g_merge
      assign mrg_line_d4[k*8+:8] = mrg_strb[k] ? mrg_data[k*8+:8] : rsp_data_d4[k*8+:8];
    end
    for (k = 0; k < WORDS; k = k + 1) begin : g_mrg_enc
      localparam [WORD_SEL_W-1:0] WORD = k;

      kl_lib_secded_enc #(
          .DATA_W (WORD_DATA_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_enc_in (
          .data (trk_mrg_data[k*WORD_DATA_W+:WORD_DATA_W]),
          .check(mrg_check_in[k*WORD_CHECK_W+:WORD_CHECK_W])
      );

      kl_lib_secded_enc #(
          .DATA_W (WORD_DATA_W),
          .CHECK_W(WORD_CHECK_W)
      ) u_enc_d4 (
          .data (mrg_line_d4[k*WORD_DATA_W+:WORD_DATA_W]),
          .check(mrg_check_d4[k*WORD_CHECK_W+:WORD_CHECK_W])
      );

      // Poison a word whose old value was lost and that the device leaves
      // partly uncovered
      assign mrg_poison_d4[k] = double_d4[k] & ~(&mrg_strb[k*8+:8]);

      // Put the atomic result over its word
      assign mrg_code_next[k*WORD_W+:WORD_W] = (atom_done && at_word == WORD) ?
          {atom_check, atom_word_a2} : mrg_code[k*WORD_W+:WORD_W];

      assign mrg_wr_code[k*WORD_W+:WORD_W] = mrg_direct ? {
        mrg_check_in[k*WORD_CHECK_W+:WORD_CHECK_W], trk_mrg_data[k*WORD_DATA_W+:WORD_DATA_W]
      } : mrg_code_next[k*WORD_W+:WORD_W];

      always @(posedge clk) begin
        if (mrg_load) begin
          mrg_code[k*WORD_W+:WORD_W] <= {
            mrg_check_in[k*WORD_CHECK_W+:WORD_CHECK_W], trk_mrg_data[k*WORD_DATA_W+:WORD_DATA_W]
          };
        end else if (rd_mrg_d4) begin
          mrg_code[k*WORD_W+:WORD_W] <= {
            mrg_check_d4[k*WORD_CHECK_W+:WORD_CHECK_W] ^ (mrg_poison_d4[k] ? POISON : 8'h00),
            mrg_line_d4[k*WORD_DATA_W+:WORD_DATA_W]
          };
        end else if (atom_done) begin
          mrg_code[k*WORD_W+:WORD_W] <= mrg_code_next[k*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  // Take the target word at D3, with its field shifted down to bit 0 and
  // trimmed to the size, the operands trimmed and the sign bit of a signed
  // order, so the adder and the compare of the atomic unit start from
  // registers. The word select, the shift and the size decode each missed
  // the clock in front of the adder. The offset, size and operation are
  // copied at D3 too, because the slot's own copies have many other loads.
  always @(posedge clk) begin
    if (rd_mrg_d3) begin
      atom_old_d4 <= fixed_d3[at_word*WORD_DATA_W+:WORD_DATA_W];
      atom_field_d4 <= (fixed_d3[at_word*WORD_DATA_W+:WORD_DATA_W] >> {at_byte, 3'b000}) &
          at_size_mask;
      atom_operand_d4 <= at_operand & at_size_mask;
      atom_compare_d4 <= at_compare & at_size_mask;
      atom_order_flip_d4 <= at_signed ? at_sign_mask : {WORD_DATA_W{1'b0}};
      atom_byte_d4 <= at_byte;
      atom_size_d4 <= at_size;
      atom_func_d4 <= at_func;
    end
  end

  // Run the target word through the atomic unit
  kl_atom #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_SETS  (NUM_SETS),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_CORES (NUM_CORES)
  ) u_atom (
      .clk                (clk),
      .rst_n              (rst_n),
      .dat_atom_valid     (atom_start),
      .dat_atom_word      (atom_old_d4),
      .dat_atom_func      (atom_func_d4),
      .dat_atom_size      (atom_size_d4),
      .dat_atom_offset    (atom_byte_d4),
      .dat_atom_field     (atom_field_d4),
      .dat_atom_operand   (atom_operand_d4),
      .dat_atom_compare   (atom_compare_d4),
      .dat_atom_order_flip(atom_order_flip_d4),
      .atom_valid_a2      (atom_valid_a2),
      .atom_word_a2       (atom_word_a2),
      .atom_old_a2        (atom_old_a2),
      .atom_write_a2      (atom_write_a2)
  );

  kl_lib_secded_enc #(
      .DATA_W (WORD_DATA_W),
      .CHECK_W(WORD_CHECK_W)
  ) u_enc_atom (
      .data (atom_word_a2),
      .check(atom_check)
  );

  // Step the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_state  <= MS_IDLE;
      mrg_wait   <= {WAIT_W{1'b0}};
      mrg_atomic <= 1'b0;
      mrg_dirty  <= 1'b0;
    end else begin
      case (mrg_state)
        MS_IDLE: begin
          if (mrg_load & ~mrg_direct) begin
            mrg_state <= (trk_mrg_full & ~trk_mrg_atomic) ? MS_WRITE : MS_READ;
          end
        end
        MS_READ: if (mrg_read) mrg_state <= MS_WAIT;
        MS_WAIT: begin
          if (refetch_d4 | at_err_d4) mrg_state <= MS_IDLE;
          else if (rd_mrg_d4) mrg_state <= mrg_atomic ? MS_ATOM : MS_WRITE;
        end
        MS_ATOM: if (atom_done) mrg_state <= (atom_write_a2 & ~mrg_write) ? MS_WRITE : MS_IDLE;
        default: if (mrg_write) mrg_state <= MS_IDLE;
      endcase
      if ((mrg_state == MS_IDLE) || mrg_read || mrg_write || (mrg_state == MS_WAIT) ||
          (mrg_state == MS_ATOM)) begin
        mrg_wait <= {WAIT_W{1'b0}};
      end else if (mrg_wait < STARVE_LIMIT) begin
        mrg_wait <= mrg_wait + 1'b1;
      end
      if (mrg_load) begin
        mrg_atomic <= trk_mrg_atomic;
        mrg_dirty  <= trk_mrg_dirty;
      end
    end
  end

  always @(posedge clk) begin
    if (mrg_load) begin
      mrg_set  <= trk_mrg_set;
      mrg_way  <= trk_mrg_way;
      mrg_trk  <= trk_mrg_trk;
      mrg_strb <= trk_mrg_atomic ? {LINE_BYTES{1'b0}} : trk_mrg_strb;
      mrg_data <= trk_mrg_data;
      mrg_at   <= trk_mrg_at;
    end
  end

  // Report the end of the slot one cycle after its write or its outcome
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_mrg_done_valid <= 1'b0;
      dat_mrg_done_trk <= {TRK_W{1'b0}};
      dat_mrg_done_wrote <= 1'b0;
      dat_mrg_done_refetch <= 1'b0;
      dat_mrg_done_at_err <= 1'b0;
    end else begin
      dat_mrg_done_valid   <= mrg_write | mrg_direct | mrg_finish;
      dat_mrg_done_wrote   <= mrg_write | mrg_direct;
      dat_mrg_done_refetch <= refetch_d4;
      dat_mrg_done_at_err  <= at_err_d4;
      if (mrg_direct) dat_mrg_done_trk <= trk_mrg_trk;
      else if (mrg_write | mrg_finish) dat_mrg_done_trk <= mrg_trk;
    end
  end

  always @(posedge clk) begin
    if (mrg_load) begin
      dat_mrg_done_old <= {AT_OPND_W{1'b0}};
    end else if (atom_done) begin
      dat_mrg_done_old <= atom_old_a2;
    end
  end

endmodule
