// ============================================================================
// ow_fmap_lanes.sv : DQ fail counters and lane storms
// ============================================================================

module ow_fmap_lanes
  import ow_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   update,
    input  logic [   DQ_LANES-1:0] dq_mask,
    input  logic [   DQ_LANES-1:0] lane_qual,
    input  logic [THRESHOLD_W-1:0] threshold,
    output logic [   DQ_LANES-1:0] new_storm,
    output logic                   fresh_lane,
    output logic [   DQ_LANES-1:0] masked,
    input  logic [   DQ_IDX_W-1:0] read_index,
    output logic [  COUNTER_W-1:0] read_count
);

  logic [  COUNTER_W-1:0] dq_count   [DQ_LANES];
  logic [THRESHOLD_W-1:0] storm_count[DQ_LANES];
  logic [   DQ_LANES-1:0] storm_hit;

  // ==========================================================================
  // Per-lane counters
  // ==========================================================================
  // Every lane is read and written in this one stage, so back-to-back fails
  // of a lane see each other's update without a bypass.
  for (genvar lane = 0; lane < DQ_LANES; lane++) begin : g_lane
    assign storm_hit[lane] = update && lane_qual[lane] && !masked[lane];
    assign new_storm[lane] = storm_hit[lane] && (threshold != '0)
        && (storm_count[lane] + 1'b1 == threshold);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        dq_count[lane]    <= '0;
        storm_count[lane] <= '0;
        masked[lane]      <= 1'b0;
      end else begin
        if (update && dq_mask[lane] && !(&dq_count[lane])) begin
          dq_count[lane] <= dq_count[lane] + 1'b1;
        end
        if (storm_hit[lane] && !(&storm_count[lane])) begin
          storm_count[lane] <= storm_count[lane] + 1'b1;
        end
        if (new_storm[lane]) begin
          masked[lane] <= 1'b1;
        end
      end
    end
  end

  assign fresh_lane = |(dq_mask & ~masked);

  // ==========================================================================
  // Register read
  // ==========================================================================
  // The table is padded to a power of two with zero entries, so an index past
  // the last lane reads zero and never leaves the array.
  localparam int unsigned READ_SLOTS = 1 << DQ_IDX_W;

  logic [COUNTER_W-1:0] read_table[READ_SLOTS];

  for (genvar slot = 0; slot < READ_SLOTS; slot++) begin : g_read_slot
    if (slot < DQ_LANES) begin : g_lane
      assign read_table[slot] = dq_count[slot];
    end else begin : g_empty
      assign read_table[slot] = '0;
    end
  end

  assign read_count = read_table[read_index];

endmodule
