// ============================================================================
// ow_trn_master_if.sv : master copy of one rank's codes
// ============================================================================

interface ow_trn_master_if;
  import ow_trn_pkg::*;

  // Byte kinds are CODE_WL to CODE_RD_VREF, deskews are read then write
  localparam int unsigned BYTE_KINDS = 5;

  logic [    RANK_W-1:0]                          rank;
  logic [BYTE_KINDS-1:0][BYTES-1:0][  CODE_W-1:0] byte_code;
  logic [           1:0][ BITS-1:0][DESKEW_W-1:0] deskew;
  logic                                           code_pending;  // step or override of rank

  modport codes(input rank, output byte_code, output deskew, output code_pending);
  modport seq(output rank, input byte_code, input deskew, input code_pending);
endinterface
