// ============================================================================
// ow_formal_tracker.sv : ID ownership of one free list
// ============================================================================

module ow_formal_tracker #(
    parameter  int unsigned IDS     = 128,
    localparam int unsigned ID_W    = $clog2(IDS),
    localparam int unsigned COUNT_W = ID_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               take,
    input logic               available,
    input logic [   ID_W-1:0] take_id,
    input logic               give,
    input logic [   ID_W-1:0] give_id,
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
  // Outstanding IDs
  // ==========================================================================
  logic               pop;
  logic [    IDS-1:0] outstanding;
  logic [COUNT_W-1:0] outstanding_count;

  assign pop = take && available;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (pop) begin
        outstanding[take_id] <= 1'b1;
      end
      if (give) begin
        outstanding[give_id] <= 1'b0;
      end
    end
  end

  always_comb begin
    outstanding_count = '0;
    for (int id = 0; id < IDS; id++) begin
      outstanding_count = outstanding_count + COUNT_W'(outstanding[id]);
    end
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) pop |-> !outstanding[take_id])
  else $error("ID %0d handed out while outstanding", take_id);

  a_give_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) give |-> outstanding[give_id])
  else $error("ID %0d returned while free", give_id);

  a_give_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) pop && give |-> take_id != give_id)
  else $error("ID %0d returned and handed out in one cycle", give_id);

  a_total :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) count + outstanding_count == COUNT_W'(IDS))
  else $error("%0d free and %0d outstanding IDs of %0d", count, outstanding_count, IDS);

endmodule
