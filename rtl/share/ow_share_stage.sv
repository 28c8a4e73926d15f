// ============================================================================
// ow_share_stage.sv : BIST request stage with stored window hits
// ============================================================================

module ow_share_stage
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned SLOTS = 2 * WINDOWS
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Request and its slot hits, active windows low, held slots high
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    input  logic [SLOTS-1:0] in_hits,

    // Commit pulse, the next edge activates the new set
    input logic               commit,
    input logic [WINDOWS-1:0] changed,
    input logic [WINDOWS-1:0] added,

    // Head
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic [SLOTS-1:0] out_hits
);

  // ==========================================================================
  // Payload
  // ==========================================================================
  // The clear resets the buffer and holds its ready low, so a push offered
  // in the clear cycle is never taken.
  logic buffer_rst_n;
  logic buffer_in_ready;
  logic push;

  assign buffer_rst_n = rst_n && !clear;
  assign push         = in_valid && !clear;
  assign in_ready     = buffer_in_ready && buffer_rst_n;

  ow_eb #(
      .WIDTH(WIDTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (buffer_rst_n),
      .in_valid (push),
      .in_ready (buffer_in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // ==========================================================================
  // Hit remap on the activation edge
  // ==========================================================================
  // Held slot w takes the old active window w on that edge, so an active hit
  // of a changed window moves to the held hit. Changed and new windows start
  // with no active hit, which at worst refuses a request they would admit.
  function automatic logic [SLOTS-1:0] remap(input logic [SLOTS-1:0] hits);
    logic [WINDOWS-1:0] active_hits;
    logic [WINDOWS-1:0] held_hits;

    active_hits = hits[WINDOWS-1:0];
    held_hits   = hits[SLOTS-1:WINDOWS];
    if (commit) begin
      held_hits   = (changed & active_hits) | (~changed & held_hits);
      active_hits = ~(changed | added) & active_hits;
    end
    return {held_hits, active_hits};
  endfunction

  // ==========================================================================
  // Hit slots
  // ==========================================================================
  // These follow the main and skid slots of the buffer, rebuilt from its
  // registered ready (low while the skid slot is full) and its output.
  logic             skid_full;
  logic             main_free;
  logic             skid_load;
  logic [SLOTS-1:0] main_hits;
  logic [SLOTS-1:0] skid_hits;

  assign skid_full = !buffer_in_ready;
  assign main_free = !out_valid || out_ready;
  assign skid_load = push && !skid_full && !main_free;

  always_ff @(posedge clk) begin
    if (main_free) begin
      main_hits <= skid_full ? remap(skid_hits) : remap(in_hits);
    end else begin
      main_hits <= remap(main_hits);
    end
    if (skid_load) begin
      skid_hits <= remap(in_hits);
    end else begin
      skid_hits <= remap(skid_hits);
    end
  end

  assign out_hits = main_hits;

endmodule
