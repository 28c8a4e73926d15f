// ============================================================================
// ow_chk_queue.sv : queue occupancy invariant and drain bound
// ============================================================================

module ow_chk_queue #(
    parameter int unsigned DEPTH       = 2,
    parameter int unsigned PTR_W       = 4,
    parameter int unsigned DRAIN_BOUND = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PTR_W-1:0] wr_count,
    input logic [PTR_W-1:0] rd_count,
    input logic             out_valid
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

  // The counters wrap, so the invariant is checked on their difference. An
  // overflow by one must not wrap to an allowed value, so the difference
  // needs DEPTH + 2 codes.
  if ((1 << PTR_W) <= DEPTH + 1) begin : g_width_error
    $error("PTR_W too narrow for DEPTH");
  end

  logic [PTR_W-1:0] occupancy;

  assign occupancy = wr_count - rd_count;

  // ==========================================================================
  // rd <= wr <= rd + DEPTH
  // ==========================================================================
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) occupancy <= PTR_W'(DEPTH))
  else $error("queue occupancy %0d outside 0..%0d", occupancy, DEPTH);

  // ==========================================================================
  // Drain bound
  // ==========================================================================
  if (DRAIN_BOUND > 0) begin : g_bound
    localparam int unsigned WAIT_W = $clog2(DRAIN_BOUND + 2);
    localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(DRAIN_BOUND + 1);

    logic              hidden;
    logic [WAIT_W-1:0] hidden_cycles;

    assign hidden = (occupancy != '0) && !out_valid;

    always_ff @(posedge clk) begin
      if (!rst_n || !hidden) begin
        hidden_cycles <= '0;
      end else if (hidden_cycles != WAIT_MAX) begin
        hidden_cycles <= hidden_cycles + 1'b1;
      end
    end

    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        hidden |-> hidden_cycles < WAIT_W'(DRAIN_BOUND))
    else $error("non-empty queue hid out_valid beyond %0d cycles", DRAIN_BOUND);
  end

endmodule
