// ============================================================================
// ow_issue_chk_ctx.sv : context table admission and return checks
// ============================================================================

module ow_issue_chk_ctx (
    input logic clk,
    input logic rst_n,
    input logic admit_valid,
    input logic admit_busy,
    input logic read_done_valid,
    input logic read_done_idle,
    input logic write_done_valid,
    input logic write_done_open
);

  // Reset taken at the last edge, checks off until the first reset
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  a_admit_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) admit_valid |-> !admit_busy)
  else $error("step admitted into a busy context");

  a_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      read_done_valid |-> !read_done_idle)
  else $error("read response for a context with no read in flight");

  a_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      write_done_valid |-> write_done_open)
  else $error("write response for a context with no write in flight");

endmodule

bind ow_issue_ctx ow_issue_chk_ctx u_ctx_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .admit_valid     (admit_valid),
    .admit_busy      (busy[admit_index]),
    .read_done_valid (read_done_valid),
    .read_done_idle  (reads_out[read_done_index] == '0),
    .write_done_valid(write_done_valid),
    .write_done_open (write_out[write_done_index])
);
