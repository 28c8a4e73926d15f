// ============================================================================
// ow_fmap_chk_classify.sv : bound checks of the classifier
// ============================================================================

module ow_fmap_chk_classify
  import ow_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 start,
    input logic                 busy,
    input logic                 read_hold,
    input logic                 read_valid,
    input logic [LOG_IDX_W-1:0] read_index,
    input logic                 write_valid,
    input logic [LOG_IDX_W-1:0] write_index
);

  // Cycles of a pass that are not held by register reads: the start, one
  // read a record and the four stages behind the last read
  localparam int unsigned PASS_BOUND = LOG_DEPTH + 6;
  localparam int unsigned PASS_W = $clog2(PASS_BOUND + 2);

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
  // Progress
  // ==========================================================================
  logic [PASS_W-1:0] pass_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !busy) begin
      pass_cycles <= '0;
    end else if (!read_hold && (pass_cycles != PASS_W'(PASS_BOUND + 1))) begin
      pass_cycles <= pass_cycles + 1'b1;
    end
  end

  a_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      busy |-> pass_cycles <= PASS_W'(PASS_BOUND))
  else $error("classifier busy for more than %0d free cycles", PASS_BOUND);

  a_yield :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) read_hold |-> !read_valid)
  else $error("classifier read while a register read waits");

  // ==========================================================================
  // Record order
  // ==========================================================================
  logic [LOG_IDX_W-1:0] next_read;
  logic [LOG_IDX_W-1:0] next_write;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      next_read  <= '0;
      next_write <= '0;
    end else begin
      if (read_valid) begin
        next_read <= next_read + 1'b1;
      end
      if (write_valid) begin
        next_write <= next_write + 1'b1;
      end
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || start)
      read_valid |-> read_index == next_read)
  else $error("classifier read record %0d out of order", read_index);

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed || start)
      write_valid |-> write_index == next_write)
  else $error("classifier wrote record %0d out of order", write_index);

endmodule

bind ow_fmap_classify ow_fmap_chk_classify u_fmap_chk_classify (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .start      (start),
    .busy       (busy),
    .read_hold  (read_hold),
    .read_valid (read_valid),
    .read_index (read_index),
    .write_valid(write_valid),
    .write_index(write_index)
);
