// ============================================================================
// ow_step_if.sv : step stream between sequencer, map and issue
// ============================================================================

interface ow_step_if;
  import ow_pkg::*;

  logic  valid;
  logic  ready;
  step_t step;

  modport source(output valid, output step, input ready);
  modport sink(input valid, input step, output ready);
  modport monitor(input valid, input step, input ready);
endinterface
