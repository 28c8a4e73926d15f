// ============================================================================
// ow_lib_chk_eb.sv : bound checks of the elastic buffer
// ============================================================================

module ow_lib_chk_eb #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Reset taken at the last edge. A one-cycle synchronous reset has already
  // risen again when the edge's assertions are evaluated, so this keeps them
  // off in that cycle too. The checks stay off until the first reset, because
  // a simulator may start from a random state with reset released.
  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  localparam int unsigned SLOTS = 2;
  localparam int unsigned COUNT_W = 3;

  // ==========================================================================
  // Channels
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH      (WIDTH),
      .STALL_BOUND(0)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .data (in_data)
  );

  ow_chk_handshake #(
      .WIDTH      (WIDTH),
      .STALL_BOUND(0)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  logic [COUNT_W-1:0] wr_count;
  logic [COUNT_W-1:0] rd_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_count <= '0;
      rd_count <= '0;
    end else begin
      wr_count <= wr_count + COUNT_W'(in_valid && in_ready);
      rd_count <= rd_count + COUNT_W'(out_valid && out_ready);
    end
  end

  ow_chk_queue #(
      .DEPTH      (SLOTS),
      .PTR_W      (COUNT_W),
      .DRAIN_BOUND(1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_count (wr_count),
      .rd_count (rd_count),
      .out_valid(out_valid)
  );

  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) (wr_count != rd_count) |-> out_valid)
  else $error("elastic buffer holds a token without out_valid");

  // A free slot is always offered once the output drains
  a_ready_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) (wr_count == rd_count) |-> in_ready)
  else $error("empty elastic buffer not ready");

endmodule

bind ow_eb ow_lib_chk_eb #(
    .WIDTH(WIDTH)
) u_lib_chk_eb (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
