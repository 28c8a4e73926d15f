// ============================================================================
// ow_rret_if.sv : read return from issue to the map decoder
// ============================================================================

// The return path never stalls. The sink ties ready high and a bound checker
// asserts that it stays high.
interface ow_rret_if;
  import ow_pkg::*;

  logic         valid;
  logic         ready;
  read_return_t ret;

  modport source(output valid, output ret, input ready);
  modport sink(input valid, input ret, output ready);
  modport monitor(input valid, input ret, input ready);
endinterface
