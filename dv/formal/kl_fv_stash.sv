// Stash write order properties

module kl_fv_stash #(
    parameter NUM_SLICES = 8,
    parameter ID_W       = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  issue,
    input logic [           5:0] issue_handle,
    input logic [      ID_W-1:0] issue_id,
    input logic                  issue_known,
    input logic                  issue_sure,
    input logic [NUM_SLICES-1:0] done,
    input logic [NUM_SLICES*8-1:0] done_flit
);

  localparam NUM_HANDLES = 64;
  localparam NUM_IDS = 1 << ID_W;

  logic [NUM_HANDLES-1:0]           handle_busy;
  logic [NUM_HANDLES-1:0][ID_W-1:0] handle_id;
  logic [NUM_HANDLES-1:0]           handle_sure;
  logic [NUM_HANDLES-1:0]           handle_done;
  logic [    NUM_IDS-1:0]           id_busy;
  logic [    NUM_IDS-1:0]           id_done;

  // Collect the completions of this cycle
  always_comb begin
    handle_done = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (done[s]) handle_done[done_flit[s*8+:6]] = 1'b1;
    end
    id_done = '0;
    for (int h = 0; h < NUM_HANDLES; h++) begin
      if (handle_done[h] && handle_busy[h] && handle_sure[h]) id_done[handle_id[h]] = 1'b1;
    end
  end

  // Follow the write line operations in the slices by handle and ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handle_busy <= '0;
      id_busy     <= '0;
    end else begin
      handle_busy <= handle_busy & ~handle_done;
      id_busy     <= id_busy & ~id_done;
      if (issue) handle_busy[issue_handle] <= 1'b1;
      if (issue && issue_sure) id_busy[issue_id] <= 1'b1;
    end
  end

  // Follow an ID only where its line tells it for certain
  always_ff @(posedge clk) begin
    if (issue) begin
      handle_id[issue_handle]   <= issue_id;
      handle_sure[issue_handle] <= issue_sure;
    end
  end

  // Issue a line only for an accepted burst
  a_stash_known_line :
  assert property (@(posedge clk) disable iff (!rst_n) !issue || issue_known);

  // Issue the next line of an ID only once the previous one is performed
  a_stash_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(issue && issue_sure) || !id_busy[issue_id] || id_done[issue_id]);

  // Reuse a handle only once its line is performed
  a_stash_handle_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue || !handle_busy[issue_handle] || handle_done[issue_handle]);

  // Complete only a line that is in the slices
  a_stash_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) (handle_done & ~handle_busy) == '0);

endmodule
