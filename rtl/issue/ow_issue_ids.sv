// ============================================================================
// ow_issue_ids.sv : free list of AXI IDs
// ============================================================================

module ow_issue_ids #(
    parameter  int unsigned IDS     = 128,
    localparam int unsigned ID_W    = $clog2(IDS),
    localparam int unsigned COUNT_W = ID_W + 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            take,
    output logic            available,
    output logic [ID_W-1:0] take_id,
    input  logic            give,
    input  logic [ID_W-1:0] give_id,
    output logic            full
);

  localparam logic [COUNT_W-1:0] ALL = COUNT_W'(IDS);

  // ==========================================================================
  // Ring of free IDs
  // ==========================================================================
  // The ring resets holding every ID, entry i holding ID i, so the pointers
  // start equal with the ring full.
  logic [   ID_W-1:0] entries    [IDS];
  logic [   ID_W-1:0] head;
  logic [   ID_W-1:0] tail;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic               pop;

  assign pop = take && available;

  always_comb begin
    count_next = count_q;
    if (pop && !give) begin
      count_next = count_q - 1'b1;
    end else if (give && !pop) begin
      count_next = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head      <= '0;
      tail      <= '0;
      count_q   <= ALL;
      available <= 1'b1;
      full      <= 1'b1;
    end else begin
      if (pop) begin
        head <= head + 1'b1;
      end
      if (give) begin
        tail <= tail + 1'b1;
      end
      count_q   <= count_next;
      available <= count_next != '0;
      full      <= count_next == ALL;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < IDS; entry++) begin
        entries[entry] <= ID_W'(entry);
      end
    end else if (give) begin
      entries[tail] <= give_id;
    end
  end

  assign take_id = entries[head];

endmodule
