// ============================================================================
// ow_issue_chk_wdata.sv : write data queue overflow and slice checks
// ============================================================================

module ow_issue_chk_wdata (
    input logic clk,
    input logic rst_n,
    input logic gen_valid,
    input logic queue_in_ready,
    input logic slices_in_step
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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) gen_valid |-> queue_in_ready)
  else $error("write data queue overflow");

  a_slices_in_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) slices_in_step)
  else $error("write queue slices out of step");

endmodule

bind ow_issue_wdata ow_issue_chk_wdata u_wdata_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gen_valid     (gen_valid),
    .queue_in_ready(queue_in_ready),
    .slices_in_step(slice_valid == {SLICES{queue_valid}})
);
