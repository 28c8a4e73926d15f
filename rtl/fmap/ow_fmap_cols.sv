// ============================================================================
// ow_fmap_cols.sv : column fail counters and column storms
// ============================================================================

module ow_fmap_cols
  import ow_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   update,
    input  logic [      COL_W-1:0] column,
    input  logic [THRESHOLD_W-1:0] threshold,
    output logic                   storm_before,
    output logic                   storm_new,
    input  logic [      COL_W-1:0] read_index,
    output logic [  COUNTER_W-1:0] read_count,
    input  logic [      COL_W-1:0] class_index,
    output logic [  COUNTER_W-1:0] class_count
);

  logic [COUNTER_W-1:0] col_count    [COLUMNS];
  logic [COUNTER_W-1:0] count_before;
  logic                 enabled;

  // ==========================================================================
  // Storm flags
  // ==========================================================================
  assign count_before = col_count[column];
  assign enabled      = (threshold != '0);
  assign storm_before = enabled && (count_before >= COUNTER_W'(threshold));
  assign storm_new    = enabled && (count_before + 1'b1 == COUNTER_W'(threshold));

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Each counter updates itself, so a column hit on consecutive reads needs no
  // bypass.
  for (genvar index = 0; index < COLUMNS; index++) begin : g_column
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        col_count[index] <= '0;
      end else if (update && (column == COL_W'(index)) && !(&col_count[index])) begin
        col_count[index] <= col_count[index] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Register and classifier reads
  // ==========================================================================
  assign read_count  = col_count[read_index];
  assign class_count = col_count[class_index];

endmodule
