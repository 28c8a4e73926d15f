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
    logic [INSTR_W-1:0]    instr;
  } pass_t;

  // ==========================================================================
  // Drain detection
  // ==========================================================================
  // Cycles after a step handshake in which the step can sit in the address
  // map's buffer or the issue input buffer while issue_idle is still high
  localparam int unsigned STEP_HIDDEN_CYCLES = 2;

endpackage
