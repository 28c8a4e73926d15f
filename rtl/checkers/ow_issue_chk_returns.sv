// ============================================================================
// ow_issue_chk_returns.sv : AR queue room and single-beat returns
// ============================================================================

module ow_issue_chk_returns (
    input logic clk,
    input logic rst_n,
    input logic ar_stage_valid,
    input logic ar_queue_in_ready,
    input logic r_valid,
    input logic r_last,
    input logic b_valid,
    input logic b_id_in_range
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

  a_ar_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      ar_stage_valid |-> ar_queue_in_ready)
  else $error("AR queue overflow");

  a_single_beat_read :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) r_valid |-> r_last)
  else $error("R beat without RLAST");

  a_write_id_range :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) b_valid |-> b_id_in_range)
  else $error("B with a write ID above the write free list");

endmodule

bind ow_issue ow_issue_chk_returns u_returns_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ar_stage_valid   (ar_stage_valid),
    .ar_queue_in_ready(ar_queue_in_ready),
    .r_valid          (axi.r_valid),
    .r_last           (axi.r_last),
    .b_valid          (axi.b_valid),
    .b_id_in_range    (axi.b_id < BIST_ID_W'(WRITE_IDS))
);
