// ============================================================================
// ow_issue_chk_ids.sv : bound checks of an ID free list
// ============================================================================

module ow_issue_chk_ids #(
    parameter  int unsigned IDS     = 128,
    localparam int unsigned ID_W    = $clog2(IDS),
    localparam int unsigned COUNT_W = ID_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               take,
    input logic               available,
    input logic               give,
    input logic               full,
    input logic [   ID_W-1:0] head,
    input logic [   ID_W-1:0] tail,
    input logic [COUNT_W-1:0] count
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
  // Occupancy
  // ==========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) count <= COUNT_W'(IDS))
  else $error("free list holds %0d IDs of %0d", count, IDS);

  // The ring is full exactly when the pointers meet with the count at IDS
  a_ring_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ID_W'(tail - head) == ID_W'(count))
  else $error("free list pointers disagree with the count");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (available == (count != '0)) && (full == (count == COUNT_W'(IDS))))
  else $error("free list flags disagree with the count");

  // ==========================================================================
  // Returns
  // ==========================================================================
  a_no_give_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) give |-> !full)
  else $error("ID returned to a full free list");

  c_empty :
  cover property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) take && !available);

endmodule
