// ============================================================================
// ow_issue_pick.sv : round-robin picker over contexts
// ============================================================================

module ow_issue_pick #(
    parameter  int unsigned WAYS    = 64,
    localparam int unsigned INDEX_W = $clog2(WAYS)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [   WAYS-1:0] request,
    input  logic               enable,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  // ==========================================================================
  // Priority split
  // ==========================================================================
  // Requests above the last pick go first, then the rest from index 0.
  logic [INDEX_W-1:0] last_pick;
  logic [   WAYS-1:0] upper_mask;
  logic [   WAYS-1:0] upper_request;
  logic               upper_any;
  logic [INDEX_W-1:0] upper_index;
  logic               lower_any;
  logic [INDEX_W-1:0] lower_index;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      upper_mask[way] = INDEX_W'(way) > last_pick;
    end
  end

  assign upper_request = request & upper_mask;

  ow_issue_first #(
      .WAYS(WAYS)
  ) u_upper (
      .request(upper_request),
      .found  (upper_any),
      .index  (upper_index)
  );

  ow_issue_first #(
      .WAYS(WAYS)
  ) u_lower (
      .request(request),
      .found  (lower_any),
      .index  (lower_index)
  );

  assign pick_valid = enable && (upper_any || lower_any);
  assign pick_index = upper_any ? upper_index : lower_index;

  // ==========================================================================
  // Pointer
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick <= INDEX_W'(WAYS - 1);
    end else if (pick_valid) begin
      last_pick <= pick_index;
    end
  end

endmodule
