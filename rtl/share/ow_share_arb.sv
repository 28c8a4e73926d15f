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
    output logic             bist_grant,
    output logic [PORTS-1:0] mission_grant,

    // Controller stage: requests held, and per port whether one of its
    // fragments is held, whether the controller takes one this cycle, and
    // whether the cycle counts toward the wait to the controller port
    input logic [STAGE_COUNT_W-1:0] stage_count,
    input logic [        PORTS-1:0] port_held,
    input logic [        PORTS-1:0] port_taken,
    input logic [        PORTS-1:0] port_forward,
    input logic [        PORTS-1:0] port_counted
);

  // A head holds the BIST back once its counted wait and the grants ahead
  // of it reach GRANT_HOLD_AT, so it is granted by its twelfth counted
  // cycle. A refused head does so one cycle earlier, because it also counts
  // cycles without the controller's ready, in which BIST grants can fill
  // the stage it needs if a commit or a mode change forwards it. A
  // forwarded head with none of its port's fragments in the stage also
  // holds it back once its wait to the controller port, the grants ahead
  // and the requests in the stage reach PORT_HOLD_AT, so the controller
  // takes it by the twelfth counted cycle of that wait.
  localparam int unsigned GRANT_HOLD_AT = 11;
  localparam int unsigned REFUSED_HOLD_AT = 10;
  localparam int unsigned PORT_HOLD_AT = 11;
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned SUM_W = WAIT_W + 1;
  localparam int unsigned TURN_BALANCE_W = WEIGHT_W + 1;

  // The registers refuse weights outside 1 to 4
  localparam int unsigned MAX_WEIGHT = 4;

  // ==========================================================================
  // State
  // ==========================================================================
  logic signed [TURN_BALANCE_W-1:0]               balance;
  logic        [         PORTS-1:0][WEIGHT_W-1:0] weight_used;
  logic        [         PORTS-1:0][  WAIT_W-1:0] wait_count;
  logic        [         PORTS-1:0][  WAIT_W-1:0] port_wait;

  // ==========================================================================
  // Interleaved weighted round robin
  // ==========================================================================
  // While both ports ask, the traffic manager goes first at a balance of
  // zero or less and the CPU above zero. A grant to the port that goes first
  // moves the balance by the other port's weight, so the grants follow the
  // weight ratio with the ports interleaved, and the balance stays within
  // the CPU's weight above zero and the traffic manager's below.
  logic                                           first;

  assign first = (balance > 0) ? 1'(PORT_CPU) : 1'(PORT_TM);

  // Grants the port going first takes before the other port's head, counted
  // as the steps of that port's weight needed to carry the balance across
  function automatic logic [WEIGHT_W-1:0] steps(input logic [WEIGHT_W-1:0] span,
                                                input logic [WEIGHT_W-1:0] step);
    logic [WEIGHT_W-1:0] left;
    steps = '0;
    left  = span;
    for (int i = 0; i < MAX_WEIGHT; i++) begin
      if (left != '0) begin
        steps = steps + 1'b1;
        left  = (left > step) ? (left - step) : '0;
      end
    end
  endfunction

  logic [PORTS-1:0][WEIGHT_W-1:0] ahead;

  always_comb begin
    ahead[PORT_TM]  = '0;
    ahead[PORT_CPU] = '0;
    if (balance > 0) begin
      ahead[PORT_TM] = steps(WEIGHT_W'(balance), weight_used[PORT_TM]);
    end else begin
      ahead[PORT_CPU] = steps(WEIGHT_W'(1 - balance), weight_used[PORT_CPU]);
    end
  end

  // ==========================================================================
  // Head deadlines
  // ==========================================================================
  // Every BIST grant and every grant ahead can cost a waiting head one
  // counted cycle, either at once or as a later cycle in which the
  // controller stage drains. A head that arrives at a port with no head
  // starts at one counted cycle, because its burst's address handshake
  // comes two cycles before it. Likewise the wait to the controller port
  // starts in the cycle after the controller takes the port's previous
  // fragment, or at one when the port has no forwarded fragment pending.
  logic [        PORTS-1:0] hold;
  logic [        PORTS-1:0] due;
  logic [        PORTS-1:0] local_due;
  logic [STAGE_COUNT_W-1:0] stage_cost;

  // A grant into an empty stage reaches the controller a cycle later, so
  // the stage costs a counted cycle even when it is empty
  assign stage_cost = (stage_count == '0) ? STAGE_COUNT_W'(1) : stage_count;

  for (genvar p = 0; p < PORTS; p++) begin : g_hold
    logic             port_pending;
    logic [SUM_W-1:0] grant_slack_used;
    logic [SUM_W-1:0] grant_hold_at;
    logic [SUM_W-1:0] port_slack_used;
    logic             grant_hold;
    logic             port_hold;

    assign grant_slack_used = SUM_W'(wait_count[p]) + SUM_W'(ahead[p]);
    assign grant_hold_at = port_forward[p] ? SUM_W'(GRANT_HOLD_AT) : SUM_W'(REFUSED_HOLD_AT);
    assign grant_hold = grant_slack_used >= grant_hold_at;
    assign port_slack_used = SUM_W'(port_wait[p]) + SUM_W'(ahead[p]) + SUM_W'(stage_cost);
    assign port_hold = port_forward[p] && !port_held[p]
        && (port_slack_used >= SUM_W'(PORT_HOLD_AT));
    assign hold[p] = mission_eligible[p] && (grant_hold || port_hold);
    assign due[p] = mission_eligible[p] && grant_hold;
    assign local_due[p] = due[p] && !port_forward[p];
    assign port_pending = port_held[p] || port_forward[p];

    always_ff @(posedge clk) begin
      if (!rst_n || mission_grant[p]) begin
        wait_count[p] <= '0;
      end else if (!mission_valid[p]) begin
        wait_count[p] <= WAIT_W'(1);
      end else if (mission_counted[p] && (wait_count[p] != '1)) begin
        wait_count[p] <= wait_count[p] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_wait[p] <= WAIT_W'(1);
      end else if (port_taken[p]) begin
        port_wait[p] <= '0;
      end else if (!port_pending) begin
        port_wait[p] <= WAIT_W'(1);
      end else if (port_counted[p] && (port_wait[p] != '1)) begin
        port_wait[p] <= port_wait[p] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Choice
  // ==========================================================================
  logic pick;
  logic pick_valid;
  logic second_due;

  // A refused head at its deadline takes its local answer ahead of the port
  // going first, unless that port's head holds the BIST back. A refused
  // head counts cycles without the controller's ready, in which the other
  // port's grants can fill the stage that it needs once a commit or a mode
  // change forwards it.
  assign second_due = mission_request[!first] && local_due[!first];

  assign bist_grant = bist_request && !(|hold);
  assign pick_valid = (|mission_request) && !bist_grant;
  assign pick       = (mission_request[first] && !(second_due && !hold[first])) ? first : !first;

  always_comb begin
    mission_grant = '0;
    if (pick_valid) begin
      mission_grant[pick] = 1'b1;
    end
  end

  // ==========================================================================
  // Balance
  // ==========================================================================
  // A grant to the port that does not go first leaves the balance alone.
  // A PORT_WEIGHT write sets it to 1 or 0 on its side of zero, which only
  // shortens what any waiting head has ahead of it.
  logic signed [TURN_BALANCE_W-1:0] balance_granted;

  always_comb begin
    balance_granted = balance;
    if (pick_valid && (pick == first)) begin
      if (first == 1'(PORT_TM)) begin
        balance_granted = balance + TURN_BALANCE_W'(weight_used[PORT_CPU]);
      end else begin
        balance_granted = balance - TURN_BALANCE_W'(weight_used[PORT_TM]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance     <= '0;
      weight_used <= {PORTS{WEIGHT_W'(1)}};
    end else if (weight != weight_used) begin
      balance     <= (balance_granted > 0) ? TURN_BALANCE_W'(1) : '0;
      weight_used <= weight;
    end else begin
      balance <= balance_granted;
    end
  end

endmodule
