// ============================================================================
// tracker.sv : ID free list ownership proof
// ============================================================================

module formal_tracker #(
    parameter  int unsigned IDS     = 8,
    localparam int unsigned ID_W    = $clog2(IDS),
    localparam int unsigned COUNT_W = ID_W + 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            take,
    input logic            give,
    input logic [ID_W-1:0] give_id
);

  logic            available;
  logic [ID_W-1:0] take_id;
  logic            full;
  logic            pop;

  ow_issue_ids #(
      .IDS(IDS)
  ) u_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .take     (take),
      .available(available),
      .take_id  (take_id),
      .give     (give),
      .give_id  (give_id),
      .full     (full)
  );

  assign pop = take && available;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Outstanding IDs
  // ==========================================================================
  logic [IDS-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (pop) begin
        outstanding[take_id] <= 1'b1;
      end
      if (give) begin
        outstanding[give_id] <= 1'b0;
      end
    end
  end

  // Responses name only outstanding IDs, because the router drops strays
  always_comb begin
    if (rst_n && give) begin
      assume (outstanding[give_id]);
    end
  end

  // ==========================================================================
  // Ownership of each ID
  // ==========================================================================
  // An ID is held once in the live part of the ring, which runs from head for
  // count entries, or it is outstanding, and never both.
  logic [    IDS-1:0][COUNT_W-1:0] held;
  logic [COUNT_W-1:0]              outstanding_count;
  logic [    IDS-1:0]              live;

  always_comb begin
    for (int slot = 0; slot < IDS; slot++) begin
      live[slot] = COUNT_W'(ID_W'(ID_W'(slot) - u_ids.head)) < u_ids.count_q;
    end
  end

  always_comb begin
    held              = '0;
    outstanding_count = '0;
    for (int id = 0; id < IDS; id++) begin
      for (int slot = 0; slot < IDS; slot++) begin
        held[id] = held[id] + COUNT_W'(live[slot] && (u_ids.entries[slot] == ID_W'(id)));
      end
      outstanding_count = outstanding_count + COUNT_W'(outstanding[id]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_take_free : assert (!pop || !outstanding[take_id]);
      a_total : assert (u_ids.count_q + outstanding_count == COUNT_W'(IDS));
      a_ring : assert (ID_W'(u_ids.tail - u_ids.head) == ID_W'(u_ids.count_q));
      a_flags :
      assert ((available == (u_ids.count_q != '0)) && (full == (u_ids.count_q == COUNT_W'(IDS))));
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_own
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_owned_once : assert (held[id] + COUNT_W'(outstanding[id]) == COUNT_W'(1));
      end
    end
  end

endmodule
