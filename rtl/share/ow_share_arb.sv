// ============================================================================
// ow_share_arb.sv : BIST and weighted mission arbiter of one channel
// ============================================================================

module ow_share_arb
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0][WEIGHT_W-1:0] weight,

    input  logic             bist_request,
    input  logic [PORTS-1:0] mission_request,
    input  logic [PORTS-1:0] mission_blocked,
    output logic             bist_grant,
    output logic [PORTS-1:0] mission_grant,

    // Checker view
    output logic last_bist
);

  // ==========================================================================
  // State
  // ==========================================================================
  logic                owner;
  logic [WEIGHT_W-1:0] taken;

  // ==========================================================================
  // Choice
  // ==========================================================================
  // The BIST is refused a second grant in a row while a mission port asks,
  // so a mission request sees at most one BIST grant between mission grants.
  logic mission_any;
  logic pick;
  logic pick_valid;

  assign mission_any = |mission_request;
  assign bist_grant  = bist_request && !(mission_any && last_bist);
  assign pick_valid  = mission_any && !bist_grant;
  assign pick        = mission_request[owner] ? owner : !owner;

  always_comb begin
    mission_grant = '0;
    if (pick_valid) begin
      mission_grant[pick] = 1'b1;
    end
  end

  // ==========================================================================
  // Weighted round robin
  // ==========================================================================
  // While the owner's forwarded head waits only for room in the controller
  // stage, a grant to the other port neither takes the turn nor ends the
  // BIST's turn. Otherwise a port whose heads are refused locally could win
  // a fresh turn, or let a BIST grant through, each time the stage is full
  // for one cycle, and the owner's wait would have no bound. A grant made
  // while the owner has no head, or is held by its own port, passes the turn
  // as usual.
  logic                counted;
  logic [WEIGHT_W-1:0] taken_next;

  assign counted    = pick_valid && ((pick == owner) || !mission_blocked[owner]);
  assign taken_next = ((pick == owner) ? taken : '0) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner     <= 1'b0;
      taken     <= '0;
      last_bist <= 1'b0;
    end else begin
      if (counted) begin
        if (taken_next >= weight[pick]) begin
          owner <= !pick;
          taken <= '0;
        end else begin
          owner <= pick;
          taken <= taken_next;
        end
      end
      last_bist <= bist_grant || (last_bist && !counted);
    end
  end

endmodule
