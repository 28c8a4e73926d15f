// ============================================================================
// ow_eb.sv : two-slot elastic buffer on flops
// ============================================================================

module ow_eb #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // ==========================================================================
  // Slots
  // ==========================================================================
  // The main slot drives the output. The skid slot catches the token that
  // arrives in the cycle the output stalls, because in_ready is a flop and
  // cannot drop in that same cycle.
  logic             main_valid;
  logic [WIDTH-1:0] main_data;
  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;

  logic             accept;
  logic             main_free;

  assign accept    = in_valid && !skid_valid;
  assign main_free = !main_valid || out_ready;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (main_free) begin
      main_valid <= skid_valid || accept;
      skid_valid <= 1'b0;
    end else if (accept) begin
      skid_valid <= 1'b1;
    end
  end

  // Data
  always_ff @(posedge clk) begin
    if (main_free) begin
      main_data <= skid_valid ? skid_data : in_data;
    end
    if (!main_free && accept) begin
      skid_data <= in_data;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign in_ready  = !skid_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

endmodule
