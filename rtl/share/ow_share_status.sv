// ============================================================================
// ow_share_status.sv : stray count, offline drain and fatal errors
// ============================================================================

module ow_share_status
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic offline,

    input logic [PORTS-1:0] ar_idle,
    input logic [PORTS-1:0] aw_idle,
    input logic             r_stray,
    input logic             b_stray,
    input logic             outside_event,

    output logic   [31:0] stray_count,
    output logic          stray_event,
    output logic          mission_drained,
    output logic          fatal,
    output error_e        fatal_code
);

  // ==========================================================================
  // Stray responses
  // ==========================================================================
  logic [1:0] stray_beats;

  assign stray_beats = 2'(r_stray) + 2'(b_stray);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_count <= '0;
      stray_event <= 1'b0;
    end else begin
      stray_event <= stray_beats != '0;
      if (stray_count > ~32'(stray_beats)) begin
        stray_count <= '1;
      end else begin
        stray_count <= stray_count + 32'(stray_beats);
      end
    end
  end

  // ==========================================================================
  // Offline drain status
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mission_drained <= 1'b0;
    end else begin
      mission_drained <= offline && (&ar_idle) && (&aw_idle);
    end
  end

  // ==========================================================================
  // Fatal errors
  // ==========================================================================
  assign fatal = stray_event || outside_event;

  always_comb begin
    if (outside_event) begin
      fatal_code = ERR_OUTSIDE;
    end else if (stray_event) begin
      fatal_code = ERR_STRAY;
    end else begin
      fatal_code = ERR_NONE;
    end
  end

endmodule
