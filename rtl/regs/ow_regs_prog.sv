// ============================================================================
// ow_regs_prog.sv : 64-instruction program store in flops
// ============================================================================

module ow_regs_prog
  import ow_pkg::*;
(
    input logic clk,

    // APB side, one 32-bit half a write
    input  logic                  wr_en,
    input  logic [PROG_IDX_W-1:0] wr_index,
    input  logic                  wr_high,
    input  logic [          31:0] wr_data,
    input  logic [PROG_IDX_W-1:0] apb_index,
    input  logic                  apb_high,
    output logic [          31:0] apb_data,

    // Sequencer read port
    input  logic [PROG_IDX_W-1:0] seq_addr,
    output logic [INSTR_W-1:0]    seq_data
);

  logic [PROG_DEPTH-1:0][INSTR_W-1:0] words;

  // ==========================================================================
  // Store
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (wr_en && wr_high) begin
      words[wr_index][63:32] <= wr_data;
    end
    if (wr_en && !wr_high) begin
      words[wr_index][31:0] <= wr_data;
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================
  assign apb_data = apb_high ? words[apb_index][63:32] : words[apb_index][31:0];

  always_ff @(posedge clk) begin
    seq_data <= words[seq_addr];
  end

endmodule
