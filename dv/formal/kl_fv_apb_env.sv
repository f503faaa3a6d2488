// APB master and slice inputs of the register proof

module kl_fv_apb_env #(
    parameter NUM_SLICES = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [          15:0] apb_paddr,
    input logic [          31:0] apb_pwdata,
    input logic                  apb_pready,
    input logic [NUM_SLICES-1:0] slice_init_done
);

  logic                  reset_done = 1'b0;
  logic                  prev_rst_n;
  logic                  prev_psel;
  logic                  prev_penable;
  logic                  prev_pready;
  logic                  prev_pwrite;
  logic [          15:0] prev_paddr;
  logic [          31:0] prev_pwdata;
  logic [NUM_SLICES-1:0] prev_init_done;
  logic                  ongoing;

  // Start in reset, then let every input run free
  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b1;
  end

  always_comb begin
    if (!reset_done) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    prev_rst_n     <= rst_n;
    prev_psel      <= apb_psel;
    prev_penable   <= apb_penable;
    prev_pready    <= apb_pready;
    prev_pwrite    <= apb_pwrite;
    prev_paddr     <= apb_paddr;
    prev_pwdata    <= apb_pwdata;
    prev_init_done <= slice_init_done;
  end

  assign ongoing = reset_done && rst_n && prev_rst_n && prev_psel && !(prev_penable && prev_pready);

  // Hold a transfer until it ends, and enter the access phase after one setup cycle
  m_apb_hold_select :
  assume property (@(posedge clk) !ongoing || (apb_psel && apb_penable));

  m_apb_hold_fields :
  assume property (@(posedge clk)
      !ongoing || (apb_pwrite == prev_pwrite && apb_paddr == prev_paddr && apb_pwdata == prev_pwdata));

  m_apb_setup_first :
  assume property (@(posedge clk)
      !apb_penable || (apb_psel && reset_done && prev_rst_n && prev_psel && !(prev_penable && prev_pready)));

  // Finish the sweep once and stay finished
  m_init_stays :
  assume property (@(posedge clk) !(reset_done && rst_n && prev_rst_n) || (prev_init_done & ~slice_init_done) == '0);

endmodule
