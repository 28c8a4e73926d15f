// ============================================================================
// ow_seq_loop.sv : four-level loop stack
// ============================================================================

module ow_seq_loop
  import ow_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  push,
    input  logic [PROG_IDX_W-1:0] push_first,
    input  logic [PROG_IDX_W-1:0] push_last,
    input  logic [LOOP_CNT_W-1:0] push_count,
    input  logic                  pop,
    input  logic                  again,
    output logic                  empty,
    output logic                  full,
    output logic [PROG_IDX_W-1:0] top_first,
    output logic [PROG_IDX_W-1:0] top_last,
    output logic                  top_final,
    output logic [    ITER_W-1:0] top_iteration
);

  localparam int unsigned DEPTH_W = $clog2(LOOP_DEPTH + 1);
  localparam int unsigned LEVEL_W = $clog2(LOOP_DEPTH);

  // ==========================================================================
  // Levels
  // ==========================================================================
  logic [   DEPTH_W-1:0]                 depth;
  logic [   LEVEL_W-1:0]                 top;
  logic [LOOP_DEPTH-1:0][PROG_IDX_W-1:0] first_q;
  logic [LOOP_DEPTH-1:0][PROG_IDX_W-1:0] last_q;
  logic [LOOP_DEPTH-1:0][LOOP_CNT_W-1:0] final_q;
  logic [LOOP_DEPTH-1:0][LOOP_CNT_W-1:0] iteration_q;

  assign top   = LEVEL_W'(depth - 1'b1);
  assign empty = depth == '0;
  assign full  = depth == DEPTH_W'(LOOP_DEPTH);

  // Depth
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      depth <= '0;
    end else if (push && !full) begin
      depth <= depth + 1'b1;
    end else if (pop && !empty) begin
      depth <= depth - 1'b1;
    end
  end

  // Level contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q     <= '0;
      last_q      <= '0;
      final_q     <= '0;
      iteration_q <= '0;
    end else if (push && !full) begin
      first_q[LEVEL_W'(depth)]     <= push_first;
      last_q[LEVEL_W'(depth)]      <= push_last;
      final_q[LEVEL_W'(depth)]     <= push_count - 1'b1;
      iteration_q[LEVEL_W'(depth)] <= '0;
    end else if (again && !empty) begin
      iteration_q[top] <= iteration_q[top] + 1'b1;
    end
  end

  // ==========================================================================
  // Top of stack
  // ==========================================================================
  assign top_first     = first_q[top];
  assign top_last      = last_q[top];
  assign top_final     = iteration_q[top] == final_q[top];
  assign top_iteration = iteration_q[top][ITER_W-1:0];

endmodule
