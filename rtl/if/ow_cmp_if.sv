// ============================================================================
// ow_cmp_if.sv : compare results into the failure map
// ============================================================================

// One transfer per returned BIST read that was compared or carried an error
// response. Reads that pass are sent too, so the map can count reads.
interface ow_cmp_if;
  import ow_pkg::*;

  logic     valid;
  logic     ready;
  logic     fail;       // data mismatch or error response
  compare_t result;

  modport source(output valid, output fail, output result, input ready);
  modport sink(input valid, input fail, input result, output ready);
  modport monitor(input valid, input fail, input result, input ready);
endinterface
