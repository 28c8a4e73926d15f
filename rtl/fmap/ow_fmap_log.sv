// ============================================================================
// ow_fmap_log.sv : logging decision and failure log RAM
// ============================================================================

module ow_fmap_log
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Processed read
    input logic        in_valid,
    input logic        in_error,
    input logic        in_fail,
    input logic        in_fresh_lane,
    input logic        in_row_before,
    input logic        in_col_before,
    input log_record_t in_record,

    // Counters and status
    output logic [LOG_IDX_W:0] log_count,
    output logic [       31:0] dropped,
    output logic [       31:0] suppressed,
    output logic               log_full,
    output logic               ev_log_full,
    output logic               busy,

    // Register read port
    input  logic                 read_request,
    input  logic [LOG_IDX_W-1:0] read_index,
    output logic                 read_grant,
    output logic [ RECORD_W-1:0] read_record
);

  // ==========================================================================
  // Decision
  // ==========================================================================
  logic new_storm;
  logic logged;
  logic has_room;

  assign new_storm = (|in_record.storm_lanes) || in_record.row_storm || in_record.col_storm;
  assign logged = in_valid
      && (in_error || (in_fail && (new_storm
      || (in_fresh_lane && !in_row_before && !in_col_before))));
  assign has_room = (log_count < (LOG_IDX_W + 1)'(LOG_DEPTH));
  assign log_full = !has_room;

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      log_count   <= '0;
      dropped     <= '0;
      suppressed  <= '0;
      ev_log_full <= 1'b0;
    end else begin
      ev_log_full <= logged && has_room && (log_count == (LOG_IDX_W + 1)'(LOG_DEPTH - 1));
      if (logged && has_room) begin
        log_count <= log_count + 1'b1;
      end
      if (logged && !has_room && !(&dropped)) begin
        dropped <= dropped + 1'b1;
      end
      if (in_valid && in_fail && !in_error && !logged && !(&suppressed)) begin
        suppressed <= suppressed + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record write
  // ==========================================================================
  logic                        write_valid;
  logic        [LOG_IDX_W-1:0] write_index;
  log_record_t                 write_record;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= logged && has_room;
    end
  end

  always_ff @(posedge clk) begin
    if (logged && has_room) begin
      write_index  <= log_count[LOG_IDX_W-1:0];
      write_record <= in_record;
    end
  end

  assign busy = write_valid;

  // ==========================================================================
  // RAM port
  // ==========================================================================
  // Record writes own the single port. A register read takes the port only in
  // a cycle without a write, and its data is valid in the next cycle.
  assign read_grant = read_request && !write_valid;

  ow_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(LOG_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (write_valid || read_grant),
      .we   (write_valid),
      .addr (write_valid ? write_index : read_index),
      .wdata(write_record),
      .rdata(read_record)
  );

endmodule
