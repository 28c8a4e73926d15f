// ============================================================================
// ow_share_worder.sv : write data in AW grant order
// ============================================================================

module ow_share_worder
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Granted AW
    input  logic        push,
    input  worder_tag_t push_tag,
    output logic        room,

    // BIST W beat, taken with its AW
    input  logic    bist_push,
    input  bist_w_t bist_beat,
    output logic    bist_room,

    // Mission W beats
    input  logic       [PORTS-1:0] port_valid,
    output logic       [PORTS-1:0] port_ready,
    input  mission_w_t [PORTS-1:0] port_beat,

    // Controller
    output logic   ddr_valid,
    input  logic   ddr_ready,
    output ddr_w_t ddr_beat,

    // Fragment whose W beats go next
    output logic        head_valid,
    output worder_tag_t head_tag,

    // Checker view
    output logic [WORDER_COUNT_W-1:0] order_count,
    output logic [BIST_W_COUNT_W-1:0] bist_count
);

  // ==========================================================================
  // Queues
  // ==========================================================================
  logic        order_valid;
  logic        order_pop;
  worder_tag_t order_head;
  logic        bist_valid;
  logic        bist_pop;
  bist_w_t     bist_head;

  ow_fifo #(
      .WIDTH($bits(worder_tag_t)),
      .DEPTH(WORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (room),
      .in_data  (push_tag),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // The BIST beats sit in lanes of equal width, each a queue of its own
  // under one push and one pop, which keeps every lane's storage under the
  // largest memory that synthesis maps to flops (4,096 bits).
  localparam int unsigned BIST_LANES = 3;
  localparam int unsigned LANE_W = $bits(bist_w_t) / BIST_LANES;

  logic [BIST_LANES-1:0]                     lane_room;
  logic [BIST_LANES-1:0]                     lane_valid;
  logic [BIST_LANES-1:0][BIST_W_COUNT_W-1:0] lane_count;
  logic [BIST_LANES-1:0][        LANE_W-1:0] lane_in;
  logic [BIST_LANES-1:0][        LANE_W-1:0] lane_out;

  assign lane_in = bist_beat;

  for (genvar lane = 0; lane < BIST_LANES; lane++) begin : g_bist_lane
    ow_fifo #(
        .WIDTH(LANE_W),
        .DEPTH(BIST_W_DEPTH)
    ) u_bist_data (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (bist_push),
        .in_ready (lane_room[lane]),
        .in_data  (lane_in[lane]),
        .out_valid(lane_valid[lane]),
        .out_ready(bist_pop),
        .out_data (lane_out[lane]),
        .count    (lane_count[lane])
    );
  end

  logic [BIST_LANES-1:1][BIST_W_COUNT_W-1:0] unused_lane_count;

  assign bist_room         = &lane_room;
  assign bist_valid        = &lane_valid;
  assign bist_head         = lane_out;
  assign bist_count        = lane_count[0];
  assign unused_lane_count = lane_count[BIST_LANES-1:1];

  // ==========================================================================
  // Beat select
  // ==========================================================================
  logic   out_room;
  logic   beat_valid;
  ddr_w_t beat;

  always_comb begin
    beat_valid = 1'b0;
    beat       = '{data: bist_head.data, strb: '1, last: 1'b1, check: bist_head.check};
    port_ready = '0;
    bist_pop   = 1'b0;
    if (order_valid) begin
      if (order_head == SRC_BIST) begin
        beat_valid = bist_valid;
        bist_pop   = bist_valid && out_room;
      end else begin
        for (int p = 0; p < PORTS; p++) begin
          if (order_head == ((p == PORT_TM) ? SRC_TM : SRC_CPU)) begin
            beat_valid = port_valid[p];
            port_ready[p] = out_room;
            beat = '{
                data: port_beat[p].data,
                strb: port_beat[p].strb,
                last: port_beat[p].last,
                check: '0
            };
          end
        end
      end
    end
  end

  assign order_pop  = beat_valid && out_room && beat.last;
  assign head_valid = order_valid;
  assign head_tag   = order_head;

  ow_eb #(
      .WIDTH($bits(ddr_w_t))
  ) u_out_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (out_room),
      .in_data  (beat),
      .out_valid(ddr_valid),
      .out_ready(ddr_ready),
      .out_data (ddr_beat)
  );

endmodule
