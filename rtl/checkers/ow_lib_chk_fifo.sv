// ============================================================================
// ow_lib_chk_fifo.sv : bound checks of the flop FIFO
// ============================================================================

module ow_lib_chk_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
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

  localparam int unsigned PTR_W = COUNT_W + 1;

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
  logic [PTR_W-1:0] wr_count;
  logic [PTR_W-1:0] rd_count;
  logic [PTR_W-1:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_count <= '0;
      rd_count <= '0;
    end else begin
      wr_count <= wr_count + PTR_W'(in_valid && in_ready);
      rd_count <= rd_count + PTR_W'(out_valid && out_ready);
    end
  end

  assign occupancy = wr_count - rd_count;

  ow_chk_queue #(
      .DEPTH      (DEPTH),
      .PTR_W      (PTR_W),
      .DRAIN_BOUND(1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_count (wr_count),
      .rd_count (rd_count),
      .out_valid(out_valid)
  );

  // ==========================================================================
  // Count and flags
  // ==========================================================================
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) PTR_W'(count) == occupancy)
  else $error("count %0d, occupancy %0d", count, occupancy);

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) in_ready == (count != COUNT_W'(DEPTH)))
  else $error("in_ready disagrees with count");

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) out_valid == (count != '0))
  else $error("out_valid disagrees with count");

endmodule

bind ow_fifo ow_lib_chk_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_lib_chk_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
