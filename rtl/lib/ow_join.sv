// ============================================================================
// ow_join.sv : join of several valid/ready inputs into one
// ============================================================================

module ow_join #(
    parameter int unsigned INPUTS = 2
) (
    input  logic [INPUTS-1:0] in_valid,
    output logic [INPUTS-1:0] in_ready,
    output logic              out_valid,
    input  logic              out_ready
);

  assign out_valid = &in_valid;
  assign in_ready  = {INPUTS{out_valid && out_ready}};

endmodule
