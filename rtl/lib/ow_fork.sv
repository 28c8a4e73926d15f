// ============================================================================
// ow_fork.sv : eager fork of one token to several branches
// ============================================================================

module ow_fork #(
    parameter int unsigned BRANCHES = 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    output logic                in_ready,
    output logic [BRANCHES-1:0] out_valid,
    input  logic [BRANCHES-1:0] out_ready
);

  // Branches that already took the current token
  logic [BRANCHES-1:0] taken;
  logic [BRANCHES-1:0] done;

  assign done      = taken | out_ready;
  assign in_ready  = &done;
  assign out_valid = {BRANCHES{in_valid}} & ~taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (in_valid && !in_ready) begin
      taken <= taken | (out_valid & out_ready);
    end else begin
      taken <= '0;
    end
  end

endmodule
