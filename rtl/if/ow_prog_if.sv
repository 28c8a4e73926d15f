// ============================================================================
// ow_prog_if.sv : program store read port for the sequencer
// ============================================================================

// Data for rd_addr appears on rd_data one cycle later.
interface ow_prog_if;
  import ow_pkg::*;

  logic [PROG_IDX_W-1:0] rd_addr;
  logic [INSTR_W-1:0]    rd_data;

  modport seq(output rd_addr, input rd_data);
  modport regs(input rd_addr, output rd_data);
endinterface
