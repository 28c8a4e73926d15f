// ============================================================================
// ow_share_chk_stage.sv : BIST request stage checks
// ============================================================================

module ow_share_chk_stage
  import ow_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned SLOTS = 2 * WINDOWS
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic               in_valid,
    input logic               in_ready,
    input logic               commit,
    input logic [WINDOWS-1:0] changed,
    input logic [WINDOWS-1:0] added,

    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [SLOTS-1:0] out_hits
);

  // Reset taken at the last edge, checks off until the first reset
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
  logic [1:0] count;
  logic       push;
  logic       pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
    end else begin
      count <= count + 2'(push) - 2'(pop);
    end
  end

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (count <= 2'd2) && ((count != '0) == out_valid))
  else $error("stage holds %0d requests, head valid %b", count, out_valid);

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      (count == 2'd2) |-> !in_ready)
  else $error("stage ready while full");

  // ==========================================================================
  // Soft reset
  // ==========================================================================
  a_clear_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) clear |-> !in_ready)
  else $error("stage ready in the clear cycle");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      clear |=> !out_valid && in_ready)
  else $error("stage not empty after the clear");

  // ==========================================================================
  // Head
  // ==========================================================================
  // A head not taken stays with its data. Its hits change only on the
  // activation edge, where an active hit of a changed window moves to the
  // held slot and changed or new windows lose theirs.
  logic [WINDOWS-1:0] active_hits;
  logic [WINDOWS-1:0] held_hits;

  assign active_hits = out_hits[WINDOWS-1:0];
  assign held_hits   = out_hits[SLOTS-1:WINDOWS];

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      out_valid && !out_ready && !clear |=> out_valid && $stable(
      out_data
  ))
  else $error("stage head changed or dropped before its grant");

  a_hits_stable :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      out_valid && !out_ready && !clear && !commit |=> $stable(
      out_hits
  ))
  else $error("stage head hits changed outside an activation edge");

  for (genvar w = 0; w < WINDOWS; w++) begin : g_remap
    a_held_hit :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        out_valid && !out_ready && !clear && commit
        |=> held_hits[w] == $past(
        changed[w] ? active_hits[w] : held_hits[w]
    ))
    else $error("stage head held hit %0d not remapped", w);

    a_active_hit :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        out_valid && !out_ready && !clear && commit
        |=> active_hits[w] == $past(
        active_hits[w] && !changed[w] && !added[w]
    ))
    else $error("stage head active hit %0d not remapped", w);
  end

endmodule

bind ow_share_stage ow_share_chk_stage #(
    .WIDTH(WIDTH),
    .SLOTS(SLOTS)
) u_stage_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .commit   (commit),
    .changed  (changed),
    .added    (added),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .out_hits (out_hits)
);
