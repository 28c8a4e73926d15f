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
    input  logic [PORTS-1:0] mission_forward,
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
  // A head refused into its local responder does not take a controller slot,
  // so its grant does not end the BIST's turn for a forwarded head. Without
  // this, BIST grants and local grants of one port could alternate while
  // the other port's forwarded head only found the controller stage full.
  logic                mission_any;
  logic                forward_any;
  logic                last_bist_forward;
  logic                pick;
  logic                pick_valid;

  assign mission_any = |mission_request;
  assign forward_any = |(mission_request & mission_forward);
  assign bist_grant  = bist_request && !(mission_any && last_bist)
      && !(forward_any && last_bist_forward);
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
  // A grant to the port that does not own the turn, made while the owner
  // does not ask, leaves the turn where it is. Taking the turn over there
  // would let a port whose heads are refused locally win a fresh turn each
  // time the owner's head waits a cycle for room at the controller, and the
  // owner's wait would have no bound.
  logic [WEIGHT_W-1:0] taken_next;

  assign taken_next = taken + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner             <= 1'b0;
      taken             <= '0;
      last_bist         <= 1'b0;
      last_bist_forward <= 1'b0;
    end else begin
      if (pick_valid && pick == owner) begin
        if (taken_next >= weight[owner]) begin
          owner <= !owner;
          taken <= '0;
        end else begin
          taken <= taken_next;
        end
      end
      last_bist         <= bist_grant || (last_bist && !pick_valid);
      last_bist_forward <= bist_grant
          || (last_bist_forward && !(pick_valid && mission_forward[pick]));
    end
  end

endmodule
