// ============================================================================
// ow_share_track.sv : per-ID sequence and outstanding counts
// ============================================================================

module ow_share_track
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fragment granted, forwarded or answered locally
    input logic                    issue_valid,
    input logic [MISSION_ID_W-1:0] issue_id,
    input logic                    issue_forward,
    input logic                    issue_last,

    // Fragment response completed towards the port
    input logic                    ctrl_done,
    input logic [MISSION_ID_W-1:0] ctrl_done_id,
    input logic                    local_done,
    input logic [MISSION_ID_W-1:0] local_done_id,

    output logic [MISSION_IDS-1:0]                    room,
    output logic [MISSION_IDS-1:0]                    forwarded,
    output logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] issue_seq,
    output logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] complete_seq,
    output logic [MISSION_IDS-1:0]                    complete_last,
    output logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] outstanding,
    output logic                                      idle
);

  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_MAX = '1;
  localparam int unsigned SEQ_SLOTS = 1 << OUTSTANDING_W;

  logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] forward_count;

  // ==========================================================================
  // Counts
  // ==========================================================================
  // Sequence counts wrap by design. The outstanding total, their difference,
  // is held below OUTSTANDING_MAX by refusing a grant at the limit, so the
  // forward count, which never exceeds it, cannot wrap either.
  for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
    logic                 issue_hit;
    logic                 forward_hit;
    logic                 ctrl_hit;
    logic                 complete_hit;
    logic [SEQ_SLOTS-1:0] last_bits;

    assign issue_hit    = issue_valid && (issue_id == MISSION_ID_W'(id));
    assign forward_hit  = issue_hit && issue_forward;
    assign ctrl_hit     = ctrl_done && (ctrl_done_id == MISSION_ID_W'(id));
    assign complete_hit = ctrl_hit || (local_done && (local_done_id == MISSION_ID_W'(id)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        issue_seq[id]     <= '0;
        complete_seq[id]  <= '0;
        forward_count[id] <= '0;
      end else begin
        if (issue_hit) begin
          issue_seq[id] <= issue_seq[id] + 1'b1;
        end
        if (complete_hit) begin
          complete_seq[id] <= complete_seq[id] + 1'b1;
        end
        forward_count[id] <= forward_count[id] + OUTSTANDING_W'(forward_hit)
            - OUTSTANDING_W'(ctrl_hit);
      end
    end

    // Last-fragment bit of every outstanding fragment, by sequence count.
    // A bit is written at its issue before it can be read, so it needs no
    // reset.
    always_ff @(posedge clk) begin
      if (issue_hit) begin
        last_bits[issue_seq[id]] <= issue_last;
      end
    end

    assign room[id]          = (issue_seq[id] - complete_seq[id]) != OUTSTANDING_MAX;
    assign forwarded[id]     = forward_count[id] != '0;
    assign complete_last[id] = last_bits[complete_seq[id]];
    assign outstanding[id]   = forward_count[id];
  end

  assign idle = forwarded == '0;

endmodule
