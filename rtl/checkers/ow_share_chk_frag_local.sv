// ============================================================================
// ow_share_chk_frag_local.sv : burst-level response checks of the merge
// ============================================================================

module ow_share_chk_frag_local
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter bit READ = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                    out_valid,
    input logic                    out_ready,
    input logic [MISSION_ID_W-1:0] out_id,
    input logic                    out_last,
    input logic                    choose_local,
    input logic                    local_last,
    input logic                    local_burst_last,
    input logic                    ctrl_last,
    input logic                    ctrl_burst_last,
    input logic                    ctrl_fold,
    input logic                    local_fold,
    input logic [MISSION_ID_W-1:0] ctrl_id,
    input logic [MISSION_ID_W-1:0] local_id,

    input logic [MISSION_IDS-1:0][1:0] worst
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

  logic send;
  logic fragment_end;
  logic burst_end;

  assign send         = out_valid && out_ready;
  assign fragment_end = choose_local ? local_last : ctrl_last;
  assign burst_end    = choose_local ? local_burst_last : ctrl_burst_last;

  a_fold_one :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !(ctrl_fold && local_fold && (ctrl_id == local_id))
      && !(send && ctrl_fold && (ctrl_id == out_id))
      && !(send && local_fold && (local_id == out_id)))
  else $error("two responses of one ID folded in one cycle");

  // Every burst starts from OKAY
  logic                    sent;
  logic [MISSION_ID_W-1:0] sent_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= 1'b0;
    end else begin
      sent <= send;
    end
    sent_id <= out_id;
  end

  a_worst_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      sent |-> worst[sent_id] == RESP_OKAY)
  else $error("worst response of ID %0d not cleared after its response", sent_id);

  if (READ) begin : g_read
    a_rlast :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        out_valid |-> (out_last == (fragment_end && burst_end)))
    else
      $error("rlast %0b where the burst's last beat is %0b", out_last, fragment_end && burst_end);

    a_no_fold :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !ctrl_fold && !local_fold && (worst == '0))
    else $error("read response folded");
  end else begin : g_write
    a_b_burst_last :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        out_valid |-> out_last && fragment_end && burst_end)
    else $error("B sent for a fragment that is not its burst's last");
  end

endmodule

bind ow_share_local ow_share_chk_frag_local #(
    .READ(READ)
) u_frag_local_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_id          (out_id),
    .out_last        (out_last),
    .choose_local    (choose_local),
    .local_last      (local_last),
    .local_burst_last(local_burst_last),
    .ctrl_last       (ctrl_last),
    .ctrl_burst_last (ctrl_burst_last),
    .ctrl_fold       (ctrl_fold),
    .local_fold      (local_fold),
    .ctrl_id         (ctrl_id),
    .local_id        (slot_id[active_slot]),
    .worst           (worst)
);
