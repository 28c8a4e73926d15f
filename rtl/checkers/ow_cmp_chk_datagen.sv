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

  // ==========================================================================
  // Fixed latency
  // ==========================================================================
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##DATAGEN_LATENCY out_valid)
  else $error("generator word missing %0d cycles after its request", DATAGEN_LATENCY);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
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
