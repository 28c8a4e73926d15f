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
    input  logic [PORTS-1:0] mission_valid,
    input  logic [PORTS-1:0] mission_eligible,
    input  logic [PORTS-1:0] mission_counted,
    input  logic [PORTS-1:0] mission_request,
    input  logic [PORTS-1:0] mission_blocked,
    output logic             bist_grant,
    output logic [PORTS-1:0] mission_grant
);

  // A head refuses the BIST once its counted wait and the grants ahead of it
  // pass this sum, so it is granted by its twelfth counted cycle at the latest
  localparam int unsigned SLACK_LIMIT = 10;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned SUM_W = WAIT_W + 1;

  // ==========================================================================
  // State
  // ==========================================================================
  logic                                 owner;
  logic [WEIGHT_W-1:0]                  taken;
  logic [   PORTS-1:0][  WAIT_W-1:0]    wait_count;

  // ==========================================================================
  // Head deadlines
  // ==========================================================================
  // Every BIST grant, and every grant left in the other port's turn, can
  // cost a waiting head one counted cycle, either at once or as a later
  // cycle in which the controller stage drains. A head refuses the BIST
  // once its counted wait and the grants ahead of it leave no such cycle.
  logic [WEIGHT_W-1:0] turn_left;
  logic [   PORTS-1:0] deadline;

  assign turn_left = (weight[owner] > taken) ? (weight[owner] - taken) : WEIGHT_W'(1);

  for (genvar p = 0; p < PORTS; p++) begin : g_deadline
    logic [WEIGHT_W-1:0] ahead;
    logic [   SUM_W-1:0] slack_used;

    assign ahead       = (owner == 1'(p)) ? '0 : turn_left;
    assign slack_used  = SUM_W'(wait_count[p]) + SUM_W'(ahead);
    assign deadline[p] = mission_eligible[p] && (slack_used > SUM_W'(SLACK_LIMIT));

    always_ff @(posedge clk) begin
      if (!rst_n || !mission_valid[p] || mission_grant[p]) begin
        wait_count[p] <= '0;
      end else if (mission_counted[p] && (wait_count[p] != '1)) begin
        wait_count[p] <= wait_count[p] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Choice
  // ==========================================================================
  logic mission_any;
  logic pick;
  logic pick_valid;

  assign mission_any = |mission_request;
  assign bist_grant  = bist_request && !(|deadline);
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
  // stage, a grant to the other port does not take the turn. Otherwise a
  // port whose heads are refused locally could win a fresh turn each time
  // the stage is full for one cycle, and the owner's wait would have no
  // bound. A grant made while the owner has no head, or is held by its own
  // port, passes the turn as usual.
  logic                counted;
  logic [WEIGHT_W-1:0] taken_next;

  assign counted    = pick_valid && ((pick == owner) || !mission_blocked[owner]);
  assign taken_next = ((pick == owner) ? taken : '0) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner <= 1'b0;
      taken <= '0;
    end else if (counted) begin
      if (taken_next >= weight[pick]) begin
        owner <= !pick;
        taken <= '0;
      end else begin
        owner <= pick;
        taken <= taken_next;
      end
    end
  end

endmodule
