// ============================================================================
// ow_fmap_chk_log.sv : bound checks of the failure log
// ============================================================================

module ow_fmap_chk_log
  import ow_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic [  LOG_IDX_W:0] log_count,
    input logic                 log_full,
    input logic                 ev_log_full,
    input logic                 write_valid,
    input logic [LOG_IDX_W-1:0] write_index,
    input logic                 read_grant
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too.
  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  // ==========================================================================
  // Count and status
  // ==========================================================================
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) log_count <= (LOG_IDX_W + 1)'(LOG_DEPTH))
  else $error("log count above the log depth");

  a_full_status :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      log_full == (log_count == (LOG_IDX_W + 1)'(LOG_DEPTH)))
  else $error("LOG_FULL disagrees with the log count");

  a_full_event :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) ev_log_full |-> log_full && $changed(
      log_count
  ))
  else $error("log full event without the 256th record");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) !$past(
      clear
  ) && $past(
      rst_n
  ) |-> (log_count - $past(
      log_count
  )) <= 1)
  else $error("log count moved by more than one");

  // ==========================================================================
  // RAM port
  // ==========================================================================
  // Records land at consecutive indices, the newest one below the count.
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen)
      write_valid |-> write_index == LOG_IDX_W'(log_count - 1'b1))
  else $error("record written out of order");

  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen) !(write_valid && read_grant))
  else $error("log RAM read and written in one cycle");

endmodule

bind ow_fmap_log ow_fmap_chk_log u_fmap_chk_log (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .log_count  (log_count),
    .log_full   (log_full),
    .ev_log_full(ev_log_full),
    .write_valid(write_valid),
    .write_index(write_index),
    .read_grant (read_grant)
);
