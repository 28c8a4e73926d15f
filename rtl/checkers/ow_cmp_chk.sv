// ============================================================================
// ow_cmp_chk.sv : bound checks of the compare unit
// ============================================================================

module ow_cmp_chk
  import ow_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input logic     in_ready,
    input logic     out_valid,
    input logic     out_ready,
    input logic     out_fail,
    // The address and program fields pass through unchecked here
    // verilator lint_off UNUSEDSIGNAL
    input compare_t out_result,
    // verilator lint_on UNUSEDSIGNAL
    input logic     busy
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too. The checks stay off until the first reset, because
  // a simulator may start from a random state with reset released.
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  localparam int unsigned LATENCY = DATAGEN_LATENCY + 2;

  // ==========================================================================
  // Return path never stalls
  // ==========================================================================
  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) in_ready)
  else $error("compare input not ready");

  a_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) out_valid |-> out_ready)
  else $error("failure map stalled a compare result");

  // ==========================================================================
  // Fixed latency and busy
  // ==========================================================================
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) in_valid |-> ##LATENCY out_valid)
  else $error("compare result missing %0d cycles after its read", LATENCY);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) out_valid |-> $past(
      in_valid, LATENCY
  ))
  else $error("compare result without a read");

  a_busy_in :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) in_valid || out_valid |-> busy)
  else $error("cmp_busy low with a read in the pipeline");

  // ==========================================================================
  // Result contents
  // ==========================================================================
  a_error_masks :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      out_valid && (out_result.resp != 2'b00) |->
      out_fail && (out_result.kind == REC_RESP_ERR) && (out_result.dq_mask == '0)
      && (out_result.beat_mask == '0) && (out_result.lane_qual == '0))
  else $error("error response compared");

  a_okay_kind :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      out_valid && (out_result.resp == 2'b00) |->
      (out_result.kind == REC_DATA_FAIL) && (out_fail == (out_result.dq_mask != '0)))
  else $error("fail flag disagrees with the DQ mask");

  a_masks_agree :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      out_valid |-> ((out_result.dq_mask == '0) == (out_result.beat_mask == '0))
      && ((out_result.lane_qual & ~out_result.dq_mask) == '0))
  else $error("beat, DQ and lane masks disagree");

endmodule

bind ow_cmp ow_cmp_chk u_cmp_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (ret.valid),
    .in_ready  (ret.ready),
    .out_valid (result.valid),
    .out_ready (result.ready),
    .out_fail  (result.fail),
    .out_result(result.result),
    .busy      (run.cmp_busy)
);
