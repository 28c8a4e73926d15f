// ============================================================================
// ow_trn_applied_if.sv : codes accepted by the PHY, with their source
// ============================================================================

interface ow_trn_applied_if;
  import ow_trn_pkg::*;

  logic                      valid;
  code_t                     code;
  code_source_e              source;
  logic                      waiting;       // a code waits in the code output register
  logic                      offered;       // a write DQ override is offered to the code channel
  logic         [RANK_W-1:0] offered_rank;

  modport codes(output valid, output code, output source, output waiting, output offered,
                output offered_rank);
  modport monitor(input valid, input code, input source, input waiting, input offered,
                  input offered_rank);
endinterface
