// ============================================================================
// ow_seq_pkg.sv : sequencer pass descriptor and constants
// ============================================================================

package ow_seq_pkg;
  import ow_pkg::*;

  // ==========================================================================
  // Pass descriptor, fetch to emit
  // ==========================================================================
  typedef enum logic [2:0] {
    PASS_ELEMENT = 3'd0,
    PASS_HAMMER  = 3'd1,
    PASS_PAUSE   = 3'd2,
    PASS_END     = 3'd3,
    PASS_ERROR   = 3'd4
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e            kind;
    logic [PROG_IDX_W-1:0] index;
    logic [ITER_W-1:0]     iteration;
    error_e                error;
    range_t                span;
    logic [WINDOWS-1:0]    hits;
    logic [INSTR_W-1:0]    instr;
  } pass_t;

  // ==========================================================================
  // Window check
  // ==========================================================================
  // Windows that hold both rows on one rank. A window covers every bank and
  // column of its rows, so only rank and rows are compared.
  function automatic logic [WINDOWS-1:0] window_hits(
      input window_t [WINDOWS-1:0] windows, input logic [RANK_W-1:0] rank_first,
      input logic [RANK_W-1:0] rank_last, input logic [ROW_W-1:0] row_a,
      input logic [ROW_W-1:0] row_b);
    logic [WINDOWS-1:0] hits;
    for (int w = 0; w < WINDOWS; w++) begin
      hits[w] = windows[w].valid && rank_first == windows[w].rank &&
          rank_last == windows[w].rank && row_a >= windows[w].row_first &&
          row_a <= windows[w].row_last && row_b >= windows[w].row_first &&
          row_b <= windows[w].row_last;
    end
    return hits;
  endfunction

endpackage
