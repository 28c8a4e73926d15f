// ============================================================================
// ow_werr_if.sv : BIST write error responses into the failure map
// ============================================================================

interface ow_werr_if;
  import ow_pkg::*;

  logic                  valid;
  logic [BIST_ID_W-1:0]  id;
  logic [1:0]            resp;
  logic [AXI_ADDR_W-1:0] addr;

  modport source(output valid, output id, output resp, output addr);
  modport sink(input valid, input id, input resp, input addr);
endinterface
