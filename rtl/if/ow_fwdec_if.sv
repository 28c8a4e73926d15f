// ============================================================================
// ow_fwdec_if.sv : rank and row decode of the firewall lanes
// ============================================================================

// Lanes: 0 traffic manager AR, 1 traffic manager AW, 2 CPU AR, 3 CPU AW,
// 4 BIST AR, 5 BIST AW.
// Decoded in ow_share, combinational through the map decoder.
interface ow_fwdec_if;
  import ow_pkg::*;

  localparam int unsigned LANES = 6;

  logic [LANES-1:0][AXI_ADDR_W-1:0] addr;
  logic [LANES-1:0][RANK_W-1:0]     rank;
  logic [LANES-1:0][ROW_W-1:0]      row;

  modport share(output addr, input rank, input row);
endinterface
