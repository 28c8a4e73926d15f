// ============================================================================
// ow_fmap_chk_log.sv : bound checks of the failure log
// ============================================================================

module ow_fmap_chk_log
  import ow_pkg::*;
#(
    parameter  int unsigned LOG_BANKS  = 4,
    localparam int unsigned BANK_SEL_W = $clog2(LOG_BANKS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic [   LOG_IDX_W:0] log_count,
    input logic                  log_full,
    input logic                  ev_log_full,
    input logic                  write_valid,
    input logic [ LOG_IDX_W-1:0] write_index,
    input logic                  read_request,
    input logic [BANK_SEL_W-1:0] read_bank,
    input logic                  read_grant,
    input logic                  class_read,
    input logic [BANK_SEL_W-1:0] class_read_bank,
    input logic                  class_write,
    input logic [BANK_SEL_W-1:0] class_write_bank
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too. The checks stay off until the first reset, because
  // a simulator may start from a random state with reset released.
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Count and status
  // ==========================================================================
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) log_count <= (LOG_IDX_W + 1)'(LOG_DEPTH))
  else $error("log count above the log depth");

  a_full_status :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      log_full == (log_count == (LOG_IDX_W + 1)'(LOG_DEPTH)))
  else $error("LOG_FULL disagrees with the log count");

  a_full_event :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ev_log_full |-> log_full && $changed(
      log_count
  ))
  else $error("log full event without the 256th record");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) !$past(
      clear
  ) && $past(
      rst_n
  ) |-> (log_count - $past(
      log_count
  )) <= 1)
  else $error("log count moved by more than one");

  // ==========================================================================
  // Log banks
  // ==========================================================================
  logic [BANK_SEL_W-1:0] write_bank;

  assign write_bank = write_index[BANK_SEL_W-1:0];

  // Banks written in the last three cycles
  logic [LOG_BANKS-2:0] recent_valid;
  logic [BANK_SEL_W-1:0] recent_bank[LOG_BANKS-1];
  logic bank_reused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= {recent_valid[LOG_BANKS-3:0], write_valid};
    end
    recent_bank[0] <= write_bank;
    for (int age = 1; age < LOG_BANKS - 1; age++) begin
      recent_bank[age] <= recent_bank[age-1];
    end
  end

  always_comb begin
    bank_reused = 1'b0;
    for (int age = 0; age < LOG_BANKS - 1; age++) begin
      if (recent_valid[age] && (recent_bank[age] == write_bank)) begin
        bank_reused = 1'b1;
      end
    end
  end

  // Records land at consecutive indices, the newest one below the count
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      write_valid |-> write_index == LOG_IDX_W'(log_count - 1'b1))
  else $error("record written out of order");

  a_bank_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) write_valid |-> !bank_reused)
  else $error("log bank written twice within %0d cycles", LOG_BANKS);

  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !(write_valid && read_grant && (write_bank == read_bank)))
  else $error("log bank read and written in one cycle");

  a_grant_with_request :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) read_grant |-> read_request)
  else $error("log bank read without a request");

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      read_request && !read_grant |=> read_grant)
  else $error("log read waited more than one cycle for its bank");

  // ==========================================================================
  // Classifier access
  // ==========================================================================
  a_class_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) !(class_write && write_valid))
  else $error("classified record written in a cycle of a new record");

  a_class_read_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      class_read |-> !read_grant && !(write_valid && (write_bank == class_read_bank))
      && !(class_write && (class_write_bank == class_read_bank)))
  else $error("classifier read of a bank that is busy");

  a_register_read_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      read_grant |-> !(class_write && (class_write_bank == read_bank)))
  else $error("register read of a bank that the classifier writes");

endmodule

bind ow_fmap_log ow_fmap_chk_log #(
    .LOG_BANKS(LOG_BANKS)
) u_fmap_chk_log (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .log_count       (log_count),
    .log_full        (log_full),
    .ev_log_full     (ev_log_full),
    .write_valid     (write_valid),
    .write_index     (write_index),
    .read_request    (read_request),
    .read_bank       (read_bank),
    .read_grant      (read_grant),
    .class_read      (class_read),
    .class_read_bank (class_read_bank),
    .class_write     (class_write),
    .class_write_bank(class_write_bank)
);
