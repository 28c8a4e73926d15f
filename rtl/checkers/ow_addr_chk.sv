// ============================================================================
// ow_addr_chk.sv : bound checks of the address map
// ============================================================================

module ow_addr_chk
  import ow_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  step_in_valid,
    input logic  step_in_ready,
    input step_t step_in,
    input logic  step_out_valid,
    input logic  step_out_ready,
    input step_t step_out,
    input logic  ret_in_valid,
    input logic  ret_in_ready,
    input logic  ret_out_valid,
    input logic  ret_out_ready
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  // ==========================================================================
  // Step channels
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      ($bits(step_t)),
      .STALL_BOUND(0)
  ) u_step_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_in_valid),
      .ready(step_in_ready),
      .data (step_in)
  );

  ow_chk_handshake #(
      .WIDTH      ($bits(step_t)),
      .STALL_BOUND(0)
  ) u_step_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(step_out_valid),
      .ready(step_out_ready),
      .data (step_out)
  );

  // ==========================================================================
  // Read return
  // ==========================================================================
  logic ret_in_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_in_seen <= 1'b0;
    end else begin
      ret_in_seen <= ret_in_valid;
    end
  end

  a_ret_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) ret_in_ready)
  else $error("read return refused by the decoder");

  a_ret_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) ret_out_valid == ret_in_seen)
  else $error("decoded return not exactly one cycle after its input");

  a_ret_out_taken :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) ret_out_valid |-> ret_out_ready)
  else $error("decoded read return stalled");

endmodule

bind ow_addr ow_addr_chk u_addr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .step_in_valid (step_in.valid),
    .step_in_ready (step_in.ready),
    .step_in       (step_in.step),
    .step_out_valid(step_out.valid),
    .step_out_ready(step_out.ready),
    .step_out      (step_out.step),
    .ret_in_valid  (ret_in.valid),
    .ret_in_ready  (ret_in.ready),
    .ret_out_valid (ret_out.valid),
    .ret_out_ready (ret_out.ready)
);
