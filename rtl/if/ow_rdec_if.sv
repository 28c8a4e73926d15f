// ============================================================================
// ow_rdec_if.sv : decoded read return from the map to compare
// ============================================================================

interface ow_rdec_if;
  import ow_pkg::*;

  logic          valid;
  logic          ready;
  read_decoded_t ret;

  modport source(output valid, output ret, input ready);
  modport sink(input valid, input ret, output ready);
  modport monitor(input valid, input ret, input ready);
endinterface
