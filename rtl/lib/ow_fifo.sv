// ============================================================================
// ow_fifo.sv : first-in first-out queue on flops
// ============================================================================

module ow_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // ==========================================================================
  // Pointers and flags
  // ==========================================================================
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic [COUNT_W-1:0] count_q;
  logic               not_full;
  logic               not_empty;

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_next;

  assign push = in_valid && not_full;
  assign pop  = out_ready && not_empty;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      count_q   <= '0;
      not_full  <= 1'b1;
      not_empty <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LAST_SLOT) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == LAST_SLOT) ? '0 : rd_ptr + 1'b1;
      end
      count_q   <= count_next;
      not_full  <= count_next != FULL;
      not_empty <= count_next != '0;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  logic [WIDTH-1:0] slots[DEPTH];

  always_ff @(posedge clk) begin
    if (push) begin
      slots[wr_ptr] <= in_data;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign in_ready  = not_full;
  assign out_valid = not_empty;
  assign count     = count_q;

  // Read by slot, so a depth below a power of two reads nothing past the end
  always_comb begin
    out_data = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (rd_ptr == PTR_W'(slot)) begin
        out_data = slots[slot];
      end
    end
  end

endmodule
