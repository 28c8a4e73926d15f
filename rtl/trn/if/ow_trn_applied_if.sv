// ============================================================================
// ow_trn_applied_if.sv : codes accepted by the PHY, with their source
// ============================================================================

interface ow_trn_applied_if;
  import ow_trn_pkg::*;

  logic         valid;
  code_t        code;
  code_source_e source;
  logic         waiting;  // a code waits in the code output register

  modport codes(output valid, output code, output source, output waiting);
  modport monitor(input valid, input code, input source, input waiting);
endinterface
