// ============================================================================
// ow_seq_walk.sv : element address walker over five fields
// ============================================================================

module ow_seq_walk
  import ow_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   load,
    input  range_t span,
    input  fast_e  fast,
    input  logic   down,
    input  logic   advance,
    output phys_t  phys,
    output logic   last
);

  // ==========================================================================
  // Walk state
  // ==========================================================================
  // The down order starts at the last value of every field and counts each
  // field down, which replays the up order backwards.
  phys_t start_q;
  phys_t stop_q;
  phys_t count_q;
  fast_e fast_q;
  logic  down_q;

  logic  end_col;
  logic  end_row;
  logic  end_ba;
  logic  end_bg;
  logic  end_rank;

  logic  move_col;
  logic  move_row;
  logic  move_ba;
  logic  move_bg;
  logic  move_rank;

  assign end_col  = count_q.col == stop_q.col;
  assign end_row  = count_q.row == stop_q.row;
  assign end_ba   = count_q.ba == stop_q.ba;
  assign end_bg   = count_q.bg == stop_q.bg;
  assign end_rank = count_q.rank == stop_q.rank;

  // ==========================================================================
  // Carry chain
  // ==========================================================================
  // Rank is always the slowest field. The unused fast axis code walks like
  // the column order.
  always_comb begin
    move_rank = 1'b0;
    unique case (fast_q)
      FAST_ROW: begin
        move_row  = 1'b1;
        move_col  = end_row;
        move_bg   = end_row && end_col;
        move_ba   = end_row && end_col && end_bg;
        move_rank = end_row && end_col && end_bg && end_ba;
      end
      FAST_BG: begin
        move_bg   = 1'b1;
        move_ba   = end_bg;
        move_col  = end_bg && end_ba;
        move_row  = end_bg && end_ba && end_col;
        move_rank = end_bg && end_ba && end_col && end_row;
      end
      default: begin
        move_col  = 1'b1;
        move_bg   = end_col;
        move_ba   = end_col && end_bg;
        move_row  = end_col && end_bg && end_ba;
        move_rank = end_col && end_bg && end_ba && end_row;
      end
    endcase
  end

  assign last = end_col && end_row && end_ba && end_bg && end_rank;

  // ==========================================================================
  // Counters
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
      stop_q  <= '0;
      count_q <= '0;
      fast_q  <= FAST_COL;
      down_q  <= 1'b0;
    end else if (load) begin
      start_q <= down ? span.last : span.first;
      stop_q  <= down ? span.first : span.last;
      count_q <= down ? span.last : span.first;
      fast_q  <= fast;
      down_q  <= down;
    end else if (advance) begin
      if (move_col) begin
        count_q.col <= end_col ? start_q.col : down_q ? count_q.col - 1'b1 : count_q.col + 1'b1;
      end
      if (move_row) begin
        count_q.row <= end_row ? start_q.row : down_q ? count_q.row - 1'b1 : count_q.row + 1'b1;
      end
      if (move_ba) begin
        count_q.ba <= end_ba ? start_q.ba : down_q ? count_q.ba - 1'b1 : count_q.ba + 1'b1;
      end
      if (move_bg) begin
        count_q.bg <= end_bg ? start_q.bg : down_q ? count_q.bg - 1'b1 : count_q.bg + 1'b1;
      end
      if (move_rank) begin
        count_q.rank <= end_rank ? start_q.rank : down_q ? count_q.rank - 1'b1 : count_q.rank + 1'b1;
      end
    end
  end

  assign phys = count_q;

endmodule
