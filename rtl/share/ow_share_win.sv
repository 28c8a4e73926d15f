// ============================================================================
// ow_share_win.sv : quarantine window hold, drain and lane decisions
// ============================================================================

module ow_share_win
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned MISSION_LANES = 4,
    parameter int unsigned BIST_LANES    = 2,
    parameter int unsigned LANES         = MISSION_LANES + BIST_LANES,
    parameter int unsigned CHANNELS      = 2,
    parameter int unsigned SLOTS         = 2 * WINDOWS
) (
    input logic clk,
    input logic rst_n,

    // Active set and its commit pulse
    input window_t [WINDOWS-1:0] windows,
    input logic                  commit,
    input logic    [WINDOWS-1:0] changed,
    input logic    [WINDOWS-1:0] added,

    // Decoded lanes, the mission heads first, then the BIST requests
    input  logic [        LANES-1:0][RANK_W-1:0] lane_rank,
    input  logic [        LANES-1:0][ ROW_W-1:0] lane_row,
    output logic [MISSION_LANES-1:0]             mission_closed,
    output logic [   BIST_LANES-1:0][ SLOTS-1:0] bist_hits,
    output logic [        SLOTS-1:0]             allowed_mask,

    // Forward counts, forwarding grants and controller completions
    input logic [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_outstanding,
    input logic [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_outstanding,
    input logic [PORTS-1:0]                                      ar_forward,
    input logic [PORTS-1:0][MISSION_ID_W-1:0]                    ar_forward_id,
    input logic [PORTS-1:0]                                      aw_forward,
    input logic [PORTS-1:0][MISSION_ID_W-1:0]                    aw_forward_id,
    input logic [PORTS-1:0]                                      r_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0]                    r_done_id,
    input logic [PORTS-1:0]                                      b_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0]                    b_done_id,

    // Hold release
    input logic               bist_busy,
    input logic               engine_idle,
    input logic [WINDOWS-1:0] windows_busy,
    input logic               soft_reset,
    input logic               soft_reset_busy,

    // Status
    output logic               drain_busy,
    output logic [WINDOWS-1:0] held,

    // Checker view
    output window_t [ WINDOWS-1:0]                                                held_windows,
    output logic    [ WINDOWS-1:0]                                                draining,
    output logic    [CHANNELS-1:0][PORTS-1:0][MISSION_IDS-1:0][OUTSTANDING_W-1:0] drain_count,
    output logic    [ WINDOWS-1:0]                                                release_hold
);

  // ==========================================================================
  // Held slots
  // ==========================================================================
  // The commit pulse comes one cycle ahead of the new set, so the windows of
  // the pulse cycle are the old versions. Held slots, drain counts and
  // draining marks all load on the edge that makes the new set active.
  //
  // A slot is released when no op of the engine belongs to its window, or
  // when the whole BIST is idle. IDs issued before a soft reset belong to no
  // known window, so the per-window release waits until they are retired.
  logic bist_idle;
  logic reset_quiet;

  assign bist_idle   = !bist_busy && engine_idle;
  assign reset_quiet = !soft_reset && !soft_reset_busy;

  for (genvar w = 0; w < WINDOWS; w++) begin : g_release
    assign release_hold[w] = (reset_quiet && !windows_busy[w]) || bist_idle;
  end

  // Registers apply a commit only when no changed window is still held, so
  // one slot per window index is enough.
  for (genvar w = 0; w < WINDOWS; w++) begin : g_held
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[w]         <= 1'b0;
        held_windows[w] <= '0;
      end else if (commit && changed[w]) begin
        held[w]         <= 1'b1;
        held_windows[w] <= windows[w];
      end else if (release_hold[w]) begin
        held[w] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Drain
  // ==========================================================================
  // Each count starts from the forward count that the edge will load, so a
  // fragment forwarded in the pulse cycle is drained too. Responses of one ID
  // return in order, so the first completions after the edge are those of
  // the fragments forwarded before it.
  logic                                            drain_start;
  logic                                            drain_open;
  logic                                            drain_end;
  logic [CHANNELS-1:0][PORTS-1:0][MISSION_IDS-1:0] count_nonzero;

  assign drain_start = commit && (added != '0);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_drain_channel
    for (genvar p = 0; p < PORTS; p++) begin : g_drain_port
      for (genvar id = 0; id < MISSION_IDS; id++) begin : g_drain_id
        logic                     done_hit;
        logic                     forward_hit;
        logic [OUTSTANDING_W-1:0] snapshot;

        if (c == 0) begin : g_read
          assign done_hit    = r_done[p] && (r_done_id[p] == MISSION_ID_W'(id));
          assign forward_hit = ar_forward[p] && (ar_forward_id[p] == MISSION_ID_W'(id));
          assign snapshot    = ar_outstanding[p][id];
        end else begin : g_write
          assign done_hit    = b_done[p] && (b_done_id[p] == MISSION_ID_W'(id));
          assign forward_hit = aw_forward[p] && (aw_forward_id[p] == MISSION_ID_W'(id));
          assign snapshot    = aw_outstanding[p][id];
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            drain_count[c][p][id] <= '0;
          end else if (drain_start) begin
            drain_count[c][p][id] <= snapshot + OUTSTANDING_W'(forward_hit)
                - OUTSTANDING_W'(done_hit);
          end else if (done_hit && count_nonzero[c][p][id]) begin
            drain_count[c][p][id] <= drain_count[c][p][id] - 1'b1;
          end
        end

        assign count_nonzero[c][p][id] = drain_count[c][p][id] != '0;
      end
    end
  end

  assign drain_end = drain_open && (count_nonzero == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_open <= 1'b0;
      draining   <= '0;
    end else if (drain_start) begin
      drain_open <= 1'b1;
      draining   <= added;
    end else if (drain_end) begin
      drain_open <= 1'b0;
      draining   <= '0;
    end
  end

  assign drain_busy = drain_open;

  // ==========================================================================
  // Lane decisions
  // ==========================================================================
  // Mission lanes decide in the cycle of the grant, with the map and windows
  // of that cycle, so a head is granted in its first cycle. BIST lanes
  // compare the request at the stage input, and the stage applies the
  // allowed mask of each cycle to the hits it stores.
  logic [WINDOWS-1:0] active_valid;
  logic [  SLOTS-1:0] closed_mask;

  for (genvar w = 0; w < WINDOWS; w++) begin : g_valid
    assign active_valid[w] = windows[w].valid;
  end

  assign closed_mask  = {held, active_valid};
  assign allowed_mask = {held, active_valid & ~draining};

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SLOTS-1:0] hit_now;

    for (genvar w = 0; w < WINDOWS; w++) begin : g_compare
      assign hit_now[w] = (lane_rank[lane] == windows[w].rank)
          && (lane_row[lane] >= windows[w].row_first)
          && (lane_row[lane] <= windows[w].row_last);
      assign hit_now[WINDOWS+w] = (lane_rank[lane] == held_windows[w].rank)
          && (lane_row[lane] >= held_windows[w].row_first)
          && (lane_row[lane] <= held_windows[w].row_last);
    end

    if (lane < MISSION_LANES) begin : g_mission
      assign mission_closed[lane] = (hit_now & closed_mask) != '0;
    end else begin : g_bist
      assign bist_hits[lane-MISSION_LANES] = hit_now;
    end
  end

endmodule
