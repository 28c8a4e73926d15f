// ============================================================================
// ow_lib_chk_fork.sv : bound checks of the eager fork
// ============================================================================

module ow_lib_chk_fork #(
    parameter int unsigned BRANCHES = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input logic                in_ready,
    input logic [BRANCHES-1:0] out_valid,
    input logic [BRANCHES-1:0] out_ready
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

  ow_chk_handshake #(
      .WIDTH      (1),
      .STALL_BOUND(0)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (1'b0)
  );

  // ==========================================================================
  // One transfer a branch for each input token
  // ==========================================================================
  // A branch that took the token shows no valid again until the input moves on
  for (genvar branch = 0; branch < BRANCHES; branch++) begin : g_branch
    a_once :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        out_valid[branch] && out_ready[branch] && !in_ready |=> !out_valid[branch])
    else $error("branch %0d offered one token twice", branch);

    a_valid_implies_input :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) out_valid[branch] |-> in_valid)
    else $error("branch %0d valid without an input token", branch);
  end

  a_complete :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      in_valid && in_ready |-> &(~out_valid | out_ready))
  else $error("input accepted while a branch still waits");

endmodule

bind ow_fork ow_lib_chk_fork #(
    .BRANCHES(BRANCHES)
) u_lib_chk_fork (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready)
);
