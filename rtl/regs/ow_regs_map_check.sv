// ============================================================================
// ow_regs_map_check.sv : address map legality check before START
// ============================================================================

module ow_regs_map_check
  import ow_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  map_t map,
    output logic map_ok
);

  // Physical bit ranges that must stay above the 4 KB boundary
  localparam int unsigned ROW_FIRST_BIT = PHYS_ROW_LSB;
  localparam int unsigned ROW_LAST_BIT = PHYS_ROW_LSB + ROW_W - 1;
  localparam int unsigned RANK_FIRST_BIT = PHYS_RANK_LSB;
  localparam int unsigned RANK_LAST_BIT = PHYS_RANK_LSB + RANK_W - 1;

  logic out_of_range;
  logic below_window;
  logic duplicate;

  // ==========================================================================
  // Select limits
  // ==========================================================================
  always_comb begin
    out_of_range = 1'b0;
    below_window = 1'b0;
    for (int bit_index = 0; bit_index < PHYS_W; bit_index++) begin
      if (map[bit_index] < MAP_SEL_W'(MAP_SEL_MIN) || map[bit_index] > MAP_SEL_W'(MAP_SEL_MAX)) begin
        out_of_range = 1'b1;
      end
      if ((bit_index >= ROW_FIRST_BIT && bit_index <= ROW_LAST_BIT) ||
          (bit_index >= RANK_FIRST_BIT && bit_index <= RANK_LAST_BIT)) begin
        if (map[bit_index] < MAP_SEL_W'(MAP_WINDOW_MIN)) begin
          below_window = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Distinct selects
  // ==========================================================================
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < PHYS_W; first++) begin
      for (int second = first + 1; second < PHYS_W; second++) begin
        if (map[first] == map[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // The map only changes on an APB write, and the next access phase comes at
  // least two cycles later, so one register stage here is never seen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_ok <= 1'b0;
    end else begin
      map_ok <= !out_of_range && !below_window && !duplicate;
    end
  end

endmodule
