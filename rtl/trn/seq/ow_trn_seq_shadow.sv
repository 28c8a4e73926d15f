// ============================================================================
// ow_trn_seq_shadow.sv : codes and deskews a failing lane returns to
// ============================================================================

module ow_trn_seq_shadow
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Step
    input  logic       [RANK_W-1:0] rank,
    input  logic                    load,        // pulse, a step begins, only when not busy
    input  code_kind_e              load_kind,   // byte kind of the step
    input  logic                    load_write,  // write DQ delays and deskews, else read
    input  logic                    settled,     // every code of the emitter applied
    output logic                    busy,

    // Master copy
    ow_trn_master_if.seq master,

    // Values at the step's start
    output logic [BYTES-1:0][  CODE_W-1:0] codes_now,  // of load_kind
    output logic [BYTES-1:0][  CODE_W-1:0] delay_now,  // read DQS or write DQ delays
    output logic [ BITS-1:0][DESKEW_W-1:0] deskew_now
);

  // ==========================================================================
  // Load
  // ==========================================================================
  // The codes of the previous step, a tracking step and an override accepted
  // before START may still be on their way to the PHY when a step begins.
  // The copy is taken once the emitter has settled and no step or override
  // of the rank is pending, so the master copy then holds what the PHY holds.
  logic       waiting;
  code_kind_e kind;
  logic       write_side;
  logic       ready;

  assign busy        = waiting;
  assign master.rank = rank;
  assign ready       = settled && !master.code_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting    <= 1'b0;
      kind       <= CODE_WL;
      write_side <= 1'b0;
    end else if (load) begin
      waiting    <= 1'b1;
      kind       <= load_kind;
      write_side <= load_write;
    end else if (ready) begin
      waiting <= 1'b0;
    end
  end

  // ==========================================================================
  // Values at the step's start
  // ==========================================================================
  logic [BYTES-1:0][CODE_W-1:0] kind_codes;

  always_comb begin
    unique case (kind)
      CODE_GATE:    kind_codes = master.byte_code[CODE_GATE];
      CODE_RD_DQS:  kind_codes = master.byte_code[CODE_RD_DQS];
      CODE_WR_DQ:   kind_codes = master.byte_code[CODE_WR_DQ];
      CODE_RD_VREF: kind_codes = master.byte_code[CODE_RD_VREF];
      default:      kind_codes = master.byte_code[CODE_WL];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      codes_now  <= '0;
      delay_now  <= '0;
      deskew_now <= '0;
    end else if (waiting && ready) begin
      codes_now  <= kind_codes;
      delay_now  <= write_side ? master.byte_code[CODE_WR_DQ] : master.byte_code[CODE_RD_DQS];
      deskew_now <= master.deskew[write_side];
    end
  end

endmodule
