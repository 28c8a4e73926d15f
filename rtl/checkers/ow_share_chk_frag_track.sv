// ============================================================================
// ow_share_chk_frag_track.sv : fragment count and last-bit checks
// ============================================================================

module ow_share_chk_frag_track
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    issue_valid,
    input logic [MISSION_ID_W-1:0] issue_id,
    input logic                    issue_last,
    input logic                    ctrl_done,
    input logic [MISSION_ID_W-1:0] ctrl_done_id,
    input logic                    local_done,
    input logic [MISSION_ID_W-1:0] local_done_id,

    input logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] issue_seq,
    input logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] complete_seq,
    input logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] outstanding,
    input logic [MISSION_IDS-1:0]                    complete_last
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

  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_MAX = '1;

  for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
    logic [OUTSTANDING_W-1:0] open_count;
    logic                     issue_hit;
    logic                     done_hit;

    assign open_count = issue_seq[id] - complete_seq[id];
    assign issue_hit = issue_valid && (issue_id == MISSION_ID_W'(id));
    assign done_hit   = (ctrl_done && (ctrl_done_id == MISSION_ID_W'(id)))
        || (local_done && (local_done_id == MISSION_ID_W'(id)));

    // The slot written at issue never holds an outstanding fragment's bit
    a_issue_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        issue_hit |-> open_count != OUTSTANDING_MAX)
    else $error("ID %0d issued over its outstanding fragments", id);

    a_done_open :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        done_hit |-> open_count != '0)
    else $error("ID %0d completed with no fragment outstanding", id);

    a_forward_within_open :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        outstanding[id] <= open_count)
    else $error("ID %0d forwards %0d of %0d open fragments", id, outstanding[id], open_count);

    // Bursts open by last bits, set at issue and cleared at completion
    logic [OUTSTANDING_W-1:0] open_bursts;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_bursts <= '0;
      end else begin
        open_bursts <= open_bursts + OUTSTANDING_W'(issue_hit && issue_last)
            - OUTSTANDING_W'(done_hit && complete_last[id]);
      end
    end

    a_last_bits :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        (open_bursts <= open_count) && ((open_count == '0) -> (open_bursts == '0)))
    else $error("ID %0d has %0d bursts open in %0d fragments", id, open_bursts, open_count);
  end

endmodule

bind ow_share_track ow_share_chk_frag_track u_frag_track_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_valid  (issue_valid),
    .issue_id     (issue_id),
    .issue_last   (issue_last),
    .ctrl_done    (ctrl_done),
    .ctrl_done_id (ctrl_done_id),
    .local_done   (local_done),
    .local_done_id(local_done_id),
    .issue_seq    (issue_seq),
    .complete_seq (complete_seq),
    .outstanding  (outstanding),
    .complete_last(complete_last)
);
