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
    input logic               full,
    input logic [COUNT_W-1:0] count,
    input logic [   ID_W-1:0] head,
    input logic [   ID_W-1:0] tail,
    input logic [   ID_W-1:0] entries  [IDS]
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

  a_ring :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (count <= COUNT_W'(IDS)) && (ID_W'(tail - head) == ID_W'(count)))
  else $error("ring from %0d to %0d holds %0d IDs", head, tail, count);

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (available == (count != '0)) && (full == (count == COUNT_W'(IDS))))
  else $error("flags disagree with %0d free IDs", count);

  // ==========================================================================
  // Place of each free ID
  // ==========================================================================
  // Each ID remembers the ring slot it was last written to. A free ID must
  // still sit in that slot, inside the live part of the ring. With the total
  // above this also shows that no live slot holds an ID twice.
  logic [IDS-1:0][ID_W-1:0] home;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        home[id] <= ID_W'(id);
      end
    end else if (give) begin
      home[give_id] <= tail;
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_id
    logic home_live;

    assign home_live = COUNT_W'(ID_W'(home[id] - head)) < count;

    a_free_held :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !outstanding[id] |-> home_live && (entries[home[id]] == ID_W'(id)))
    else $error("free ID %0d not in ring slot %0d", id, home[id]);
  end

endmodule
