// ============================================================================
// ow_cmp_chk_datagen.sv : bound checks of the data generator
// ============================================================================

module ow_cmp_chk_datagen
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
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

  // ==========================================================================
  // Fixed latency
  // ==========================================================================
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) in_valid |-> ##DATAGEN_LATENCY out_valid)
  else $error("generator word missing %0d cycles after its request", DATAGEN_LATENCY);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) out_valid |-> $past(
      in_valid, DATAGEN_LATENCY
  ))
  else $error("generator word without a request");

endmodule

bind ow_datagen ow_cmp_chk_datagen u_cmp_chk_datagen (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
