// ============================================================================
// ow_trn_seq_pkg.sv : jobs, modes and services of the sequencer
// ============================================================================

package ow_trn_seq_pkg;
  import ow_trn_pkg::*;

  // ==========================================================================
  // Jobs of the op and code emitter
  // ==========================================================================
  typedef enum logic [1:0] {
    JOB_OP    = 2'd0,   // one op as given
    JOB_DATA  = 2'd1,   // data ops of a point
    JOB_CODES = 2'd2    // code writes to bytes or bits
  } job_kind_e;

  typedef enum logic [1:0] {
    DATA_PULSE      = 2'd0,  // N write-leveling pulses
    DATA_READ       = 2'd1,  // N reads of the given kind
    DATA_WRITE      = 2'd2,  // N writes
    DATA_WRITE_READ = 2'd3   // N writes, then N reads of the same columns
  } data_kind_e;

  localparam int unsigned COUNT_W = VOTE_W;

  typedef struct packed {
    job_kind_e                kind;
    op_t                      op;
    data_kind_e               data;
    read_kind_e               read_kind;
    logic [RANK_W-1:0]        rank;
    logic [COUNT_W-1:0]       count;
    logic [PATTERN_KEY_W-1:0] key;
    logic [DFI_ADDR_W-1:0]    column;
    logic [BYTES-1:0]         byte_mask;
    code_kind_e               code_kind;
    logic                     per_bit;
    logic [BITS-1:0]          code_mask;
    logic [CODE_W-1:0]        offset;
  } job_t;

  // ==========================================================================
  // DRAM modes of a rank
  // ==========================================================================
  typedef enum logic [2:0] {
    MODE_NORMAL   = 3'd0,
    MODE_WL       = 3'd1,  // MR1 write leveling, other ranks' outputs off
    MODE_MPR_GATE = 3'd2,  // MR3 MPR page 0 and MR4 read preamble training
    MODE_MPR      = 3'd3,  // MR3 MPR page 0
    MODE_VREF     = 3'd4   // MR6 VrefDQ training
  } dram_mode_e;


  // Modes in which DDR4 allows no REF: every mode but normal
  function automatic logic mode_blocks_refresh(input dram_mode_e mode);
    return mode != MODE_NORMAL;
  endfunction

  // ==========================================================================
  // Services of the sweep engine
  // ==========================================================================
  typedef enum logic [2:0] {
    SVC_SWEEP    = 3'd0,  // sweep points with refresh at their boundaries
    SVC_ENTER    = 3'd1,  // pull-in refresh if needed, then mode entry
    SVC_EXIT     = 3'd2,  // mode exit
    SVC_JOB      = 3'd3,  // one job
    SVC_PAY_DEBT = 3'd4,  // PREA and REF of every present rank that owes
    SVC_CLOSE    = 3'd5   // PREA of every present rank
  } service_e;

  // Procedures of the steps, in step order, also the final eyes after a
  // Vref scan
  typedef enum logic [2:0] {
    PROC_WL,
    PROC_GATE,
    PROC_READ_EYE,
    PROC_READ_VREF,
    PROC_CYCLE,
    PROC_WRITE_EYE,
    PROC_WRITE_VREF
  } proc_e;

  // Byte code a procedure trains
  function automatic code_kind_e proc_code_kind(input proc_e proc);
    case (proc)
      PROC_WL, PROC_CYCLE: return CODE_WL;
      PROC_GATE:           return CODE_GATE;
      PROC_READ_EYE:       return CODE_RD_DQS;
      PROC_READ_VREF:      return CODE_RD_VREF;
      default:             return CODE_WR_DQ;
    endcase
  endfunction

  // DRAM mode of a procedure
  function automatic dram_mode_e proc_mode(input proc_e proc);
    case (proc)
      PROC_WL:                       return MODE_WL;
      PROC_GATE:                     return MODE_MPR_GATE;
      PROC_READ_EYE, PROC_READ_VREF: return MODE_MPR;
      default:                       return MODE_NORMAL;
    endcase
  endfunction

  // Commands from the run control to the step procedures
  typedef enum logic [2:0] {
    CMD_RANK   = 3'd0,   // a new rank: no lane skipped yet
    CMD_PROC   = 3'd1,   // the procedure of the current step
    CMD_NORMAL = 3'd2,   // leave any DRAM mode
    CMD_PAY    = 3'd3,   // PREA and the refreshes owed
    CMD_CLOSE  = 3'd4    // PREA of every present rank
  } command_e;

  // Per-point data of a sweep
  typedef enum logic [1:0] {
    POINT_PULSE      = 2'd0,
    POINT_GATE_READ  = 2'd1,
    POINT_MPR_READ   = 2'd2,
    POINT_WRITE_READ = 2'd3
  } point_kind_e;

  // Deskews written after a step: zero, the eye's or the old one for a
  // failing bit, zero or the old one of a failing byte
  localparam logic [1:0] BITS_ZERO = 2'd0;
  localparam logic [1:0] BITS_RESULT = 2'd1;
  localparam logic [1:0] BITS_CYCLE = 2'd2;

  // ==========================================================================
  // Sweep ranges
  // ==========================================================================
  localparam logic [CODE_W-1:0] GATE_MIDDLE = CODE_W'(TAPS_PER_CK / 2);
  localparam logic [CODE_W-1:0] FINE_MARGIN = CODE_W'(2);
  localparam int unsigned FINE_EXTRA = 5;
  localparam int unsigned CYCLE_STEP_LOG = 7;  // one CK per cycle-select candidate

  // Points of a sweep of 2^width taps
  function automatic logic [GATE_W:0] sweep_points(input int unsigned width,
                                                   input logic [STEP_LOG_W-1:0] step_log);
    return (GATE_W + 1)'((1 << width) >> step_log);
  endfunction

  // Fine sweep from a coarse edge: two taps and a coarse step below it,
  // five points more than a coarse step
  function automatic logic [CODE_W-1:0] fine_base(input logic [CODE_W-1:0] edge_code,
                                                  input logic [CODE_W-1:0] middle,
                                                  input logic [STEP_LOG_W-1:0] coarse_log);
    logic [CODE_W:0] back;
    back = (CODE_W + 1)'(middle) + (CODE_W + 1)'(FINE_MARGIN) + ((CODE_W + 1)'(1) << coarse_log);
    return ({1'b0, edge_code} > back) ? CODE_W'({1'b0, edge_code} - back) : '0;
  endfunction

  function automatic logic [GATE_W:0] fine_points(input logic [STEP_LOG_W-1:0] coarse_log);
    return (GATE_W + 1)'((1 << coarse_log) + FINE_EXTRA);
  endfunction

  // Code kind moved by a sweep mode
  function automatic code_kind_e swept_kind(input sweep_mode_e mode);
    case (mode)
      SWEEP_WL_EDGE, SWEEP_FIRST: return CODE_WL;
      SWEEP_GATE_EDGE:            return CODE_GATE;
      SWEEP_READ_EYE:             return CODE_RD_DQS;
      default:                    return CODE_WR_DQ;
    endcase
  endfunction

  // ==========================================================================
  // DDR4 mode-register bits
  // ==========================================================================
  localparam int unsigned MR_W = 14;
  localparam int unsigned MR1_WL_ENABLE = 7;
  localparam int unsigned MR1_QOFF = 12;
  localparam int unsigned MR3_MPR_ENABLE = 2;
  localparam int unsigned MR4_PREAMBLE_TRN = 10;
  localparam int unsigned MR6_VREF_TRAIN = 7;

  localparam logic [1:0] MR3_PAGE_0 = 2'b00;
  localparam logic [1:0] MR3_FORMAT_STAGGER = 2'b10;

endpackage
