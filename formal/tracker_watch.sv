// ============================================================================
// tracker_watch.sv : ID free list ownership at full size
// ============================================================================

module formal_tracker_watch #(
    parameter  int unsigned IDS     = 128,
    localparam int unsigned ID_W    = $clog2(IDS),
    localparam int unsigned COUNT_W = ID_W + 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            take,
    input logic            give,
    input logic [ID_W-1:0] give_id,

    // Watched ID, chosen freely and then held
    input logic [ID_W-1:0] watch_id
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
  // Reset and held choice
  // ==========================================================================
  logic            started = 1'b0;
  logic [ID_W-1:0] watch_id_q;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    watch_id_q <= watch_id;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_id == watch_id_q);
    end
  end

  // ==========================================================================
  // Outstanding IDs
  // ==========================================================================
  // Only the watched ID keeps its own flag. The outstanding total is counted
  // from takes and gives, which equals the number of outstanding IDs as long
  // as no ID is handed out twice.
  logic               watch_take;
  logic               watch_give;
  logic               watch_outstanding;
  logic [COUNT_W-1:0] outstanding_count;

  assign watch_take = pop && (take_id == watch_id);
  assign watch_give = give && (give_id == watch_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_outstanding <= 1'b0;
      outstanding_count <= '0;
    end else begin
      if (watch_give) begin
        watch_outstanding <= 1'b0;
      end else if (watch_take) begin
        watch_outstanding <= 1'b1;
      end
      outstanding_count <= outstanding_count + COUNT_W'(pop) - COUNT_W'(give);
    end
  end

  // A give names an outstanding ID, because the router drops strays. For an
  // ID other than the watched one only its consequence is kept, that some ID
  // is outstanding.
  always_comb begin
    if (rst_n && give) begin
      assume (outstanding_count != '0);
      assume (!watch_give || watch_outstanding);
    end
  end

  // ==========================================================================
  // Where the watched ID is held
  // ==========================================================================
  // The ring slot last written with the watched ID. While the ID is free it
  // sits in that slot, inside the live part of the ring, and in no other live
  // slot. While it is outstanding no live slot holds it.
  logic [ID_W-1:0] home_slot;
  logic            home_live;
  logic [ IDS-1:0] live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_slot <= watch_id;
    end else if (watch_give) begin
      home_slot <= u_ids.tail;
    end
  end

  assign home_live = COUNT_W'(ID_W'(home_slot - u_ids.head)) < u_ids.count_q;

  always_comb begin
    for (int slot = 0; slot < IDS; slot++) begin
      live[slot] = COUNT_W'(ID_W'(ID_W'(slot) - u_ids.head)) < u_ids.count_q;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_take_free : assert (!watch_take || !watch_outstanding);
      a_total :
      assert ((u_ids.count_q <= COUNT_W'(IDS))
          && (u_ids.count_q + outstanding_count == COUNT_W'(IDS)));
      a_ring : assert (ID_W'(u_ids.tail - u_ids.head) == ID_W'(u_ids.count_q));
      a_flags :
      assert ((available == (u_ids.count_q != '0)) && (full == (u_ids.count_q == COUNT_W'(IDS))));
      a_free_held :
      assert (watch_outstanding || (home_live && (u_ids.entries[home_slot] == watch_id)));
    end
  end

  for (genvar slot = 0; slot < IDS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_held_once :
        assert (!(live[slot] && (u_ids.entries[slot] == watch_id))
            || (!watch_outstanding && (home_slot == ID_W'(slot))));
      end
    end
  end

endmodule
