// ============================================================================
// ow_seq_ctl_if.sv : run commands and run status between regs and sequencer
// ============================================================================

interface ow_seq_ctl_if;
  import ow_pkg::*;

  // Commands, one-cycle pulses
  logic                  start;
  logic                  abort;

  // Status
  run_state_e            state;
  error_e                error;
  logic [PROG_IDX_W-1:0] error_index;
  logic                  busy;

  // Events, one-cycle pulses
  logic                  ev_done;        // run ended, done or aborted
  logic                  ev_prog_error;
  logic                  ev_fatal;

  modport regs(
      output start, output abort,
      input state, input error, input error_index, input busy,
      input ev_done, input ev_prog_error, input ev_fatal
  );

  modport seq(
      input start, input abort,
      output state, output error, output error_index, output busy,
      output ev_done, output ev_prog_error, output ev_fatal
  );
endinterface
