// ============================================================================
// ow_fmap_rowtab.sv : failing row table and row storms
// ============================================================================

module ow_fmap_rowtab
  import ow_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              update,
    input  logic [             ROW_KEY_W-1:0] row_key,
    input  logic [           THRESHOLD_W-1:0] threshold,
    output logic                              storm_before,
    output logic                              storm_new,
    input  logic [$clog2(ROW_TABLE_SIZE)-1:0] read_index,
    output logic                              read_valid,
    output logic [             ROW_KEY_W-1:0] read_key,
    output logic [             COUNTER_W-1:0] read_fails,
    input  logic [             ROW_KEY_W-1:0] class_key,
    output logic                              class_hit,
    output logic [             COUNTER_W-1:0] class_fails
);

  localparam int unsigned ENTRIES = ROW_TABLE_SIZE;

  logic [  ENTRIES-1:0] entry_valid;
  logic [ROW_KEY_W-1:0] entry_key    [ENTRIES];
  logic [COUNTER_W-1:0] entry_fails  [ENTRIES];

  // ==========================================================================
  // Lookup
  // ==========================================================================
  logic [  ENTRIES-1:0] hit;
  logic [  ENTRIES-1:0] first_free;
  logic [  ENTRIES-1:0] allocate;
  logic                 any_hit;
  logic                 tracked;
  logic [COUNTER_W-1:0] fails_before;
  logic [COUNTER_W-1:0] fails_after;
  logic                 enabled;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_match
    assign hit[entry] = entry_valid[entry] && (entry_key[entry] == row_key);
  end

  // Lowest free entry, one-hot
  assign first_free = ~entry_valid & (entry_valid + 1'b1);

  assign any_hit = |hit;
  assign tracked = any_hit || !(&entry_valid);
  assign allocate = (update && !any_hit) ? first_free : '0;

  always_comb begin
    fails_before = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      fails_before |= hit[entry] ? entry_fails[entry] : '0;
    end
  end

  assign fails_after  = any_hit ? (fails_before + COUNTER_W'(!(&fails_before))) : COUNTER_W'(1);
  assign enabled      = (threshold != '0);
  assign storm_before = enabled && any_hit && (fails_before >= COUNTER_W'(threshold));
  assign storm_new    = enabled && tracked && (fails_after == COUNTER_W'(threshold));

  // ==========================================================================
  // Entries
  // ==========================================================================
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        entry_valid[entry] <= 1'b0;
      end else if (allocate[entry]) begin
        entry_valid[entry] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        entry_fails[entry] <= '0;
      end else if (allocate[entry]) begin
        entry_fails[entry] <= COUNTER_W'(1);
      end else if (update && hit[entry] && !(&entry_fails[entry])) begin
        entry_fails[entry] <= entry_fails[entry] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        entry_key[entry] <= '0;
      end else if (allocate[entry]) begin
        entry_key[entry] <= row_key;
      end
    end
  end

  // ==========================================================================
  // Register read
  // ==========================================================================
  assign read_valid = entry_valid[read_index];
  assign read_key   = entry_key[read_index];
  assign read_fails = entry_fails[read_index];

  // ==========================================================================
  // Classifier lookup
  // ==========================================================================
  logic [ENTRIES-1:0] class_match;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_class_match
    assign class_match[entry] = entry_valid[entry] && (entry_key[entry] == class_key);
  end

  always_comb begin
    class_fails = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      class_fails |= class_match[entry] ? entry_fails[entry] : '0;
    end
  end

  assign class_hit = |class_match;

endmodule
