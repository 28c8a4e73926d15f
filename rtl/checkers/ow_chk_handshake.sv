// ============================================================================
// ow_chk_handshake.sv : valid/ready persistency and stall bound
// ============================================================================

module ow_chk_handshake #(
    parameter int unsigned WIDTH       = 1,
    parameter int unsigned STALL_BOUND = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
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
  // Persistency
  // ==========================================================================
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) valid && !ready |=> valid)
  else $error("valid dropped while not ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) valid && !ready |=> $stable(
      data
  ))
  else $error("data changed while not ready");

  // ==========================================================================
  // Stall bound
  // ==========================================================================
  // stall_cycles counts the consecutive earlier cycles in which valid waited
  if (STALL_BOUND > 0) begin : g_bound
    localparam int unsigned STALL_W = $clog2(STALL_BOUND + 2);
    localparam logic [STALL_W-1:0] STALL_MAX = STALL_W'(STALL_BOUND + 1);

    logic [STALL_W-1:0] stall_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !(valid && !ready)) begin
        stall_cycles <= '0;
      end else if (stall_cycles != STALL_MAX) begin
        stall_cycles <= stall_cycles + 1'b1;
      end
    end

    a_stall_bound :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        valid && !ready |-> stall_cycles < STALL_W'(STALL_BOUND))
    else $error("valid stalled beyond %0d cycles", STALL_BOUND);
  end

endmodule
