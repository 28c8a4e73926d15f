// ============================================================================
// ow_fmap_classify.sv : log record classifier
// ============================================================================

module ow_fmap_classify
  import ow_pkg::*;
#(
    parameter int unsigned BANKS        = 16,
    parameter int unsigned BANK_COUNT_W = 13
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,

    // Settings and failure map state
    input logic [     LOG_IDX_W:0] log_count,
    input logic [ THRESHOLD_W-1:0] lane_threshold,
    input logic [ THRESHOLD_W-1:0] row_threshold,
    input logic [ THRESHOLD_W-1:0] col_threshold,
    input logic [      RANK_W-1:0] bitmap_rank,
    input logic [    DQ_LANES-1:0] masked_lanes,
    input logic [BANK_COUNT_W-1:0] bank_count    [BANKS],

    // Column and row lookups
    output logic [    COL_W-1:0] column,
    input  logic [COUNTER_W-1:0] column_count,
    output logic [ROW_KEY_W-1:0] row_key,
    input  logic                 row_hit,
    input  logic [COUNTER_W-1:0] row_fails,

    // Log port
    input  logic                 read_hold,
    output logic                 read_valid,
    output logic [LOG_IDX_W-1:0] read_index,
    input  logic [ RECORD_W-1:0] read_record,
    output logic                 write_valid,
    output logic [LOG_IDX_W-1:0] write_index,
    output logic [ RECORD_W-1:0] write_record,

    output logic busy
);

  localparam int unsigned BANK_FULL = 16;

  // ==========================================================================
  // Record reads
  // ==========================================================================
  // Reads give way to a register read of the log, which may take any bank.
  logic               active;
  logic [LOG_IDX_W:0] next_index;

  assign read_valid = active && !read_hold && (next_index < log_count);
  assign read_index = next_index[LOG_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active     <= 1'b0;
      next_index <= '0;
    end else if (start) begin
      active     <= 1'b1;
      next_index <= '0;
    end else if (active) begin
      if (next_index >= log_count) begin
        active <= 1'b0;
      end else if (read_valid) begin
        next_index <= next_index + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fetch stage
  // ==========================================================================
  logic                        fetch_valid;
  logic        [LOG_IDX_W-1:0] fetch_index;
  logic                        rule_valid;
  logic        [LOG_IDX_W-1:0] rule_index;
  log_record_t                 rule_record;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetch_valid <= 1'b0;
      rule_valid  <= 1'b0;
    end else begin
      fetch_valid <= read_valid;
      rule_valid  <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      fetch_index <= read_index;
    end
  end

  // The bank output holds only until the next read of that bank
  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      rule_index  <= fetch_index;
      rule_record <= log_record_t'(read_record);
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
  logic                         dq_rule;
  logic                         column_rule;
  logic                         row_rule;
  logic                         bank_rule;
  logic         [BG_W+BA_W-1:0] bank;
  fault_class_e                 record_class;

  assign column = rule_record.phys.col;
  assign row_key = {
    rule_record.phys.rank, rule_record.phys.bg, rule_record.phys.ba, rule_record.phys.row
  };
  assign bank = {rule_record.phys.bg, rule_record.phys.ba};

  assign dq_rule = (lane_threshold != '0) && ((rule_record.dq_mask & ~masked_lanes) == '0);
  assign column_rule = (col_threshold != '0) && (column_count >= COUNTER_W'(col_threshold));
  assign row_rule = (row_threshold != '0) && row_hit && (row_fails >= COUNTER_W'(row_threshold));
  assign bank_rule = (rule_record.phys.rank == bitmap_rank)
      && (bank_count[bank] >= BANK_COUNT_W'(BANK_FULL));

  always_comb begin
    if (rule_record.kind != REC_DATA_FAIL) begin
      record_class = CLASS_NONE;
    end else if (dq_rule) begin
      record_class = CLASS_DQ;
    end else if (column_rule) begin
      record_class = CLASS_COLUMN;
    end else if (row_rule) begin
      record_class = CLASS_ROW;
    end else if (bank_rule) begin
      record_class = CLASS_BANK;
    end else begin
      record_class = CLASS_CELL;
    end
  end

  // ==========================================================================
  // Write back
  // ==========================================================================
  log_record_t classified;

  always_comb begin
    classified             = rule_record;
    classified.fault_class = record_class;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= rule_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rule_valid) begin
      write_index  <= rule_index;
      write_record <= classified;
    end
  end

  assign busy = start || active || fetch_valid || rule_valid || write_valid;

endmodule
