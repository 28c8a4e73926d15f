// ============================================================================
// ow_share_req.sv : request channel arbitration and controller stage
// ============================================================================

module ow_share_req
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0][WEIGHT_W-1:0] weight,

    // BIST head
    input logic                  bist_valid,
    input logic [ BIST_ID_W-1:0] bist_id,
    input logic [AXI_ADDR_W-1:0] bist_addr,
    input logic                  bist_allowed,
    input logic                  bist_room,

    // Mission heads
    input logic         [PORTS-1:0] mission_valid,
    input mission_req_t [PORTS-1:0] mission_head,
    input logic         [PORTS-1:0] mission_refuse,
    input logic         [PORTS-1:0] local_room,
    input logic         [PORTS-1:0] seq_room,
    input logic                     forward_room,

    // Grants
    output logic             bist_grant,
    output logic [PORTS-1:0] forward_grant,
    output logic [PORTS-1:0] local_grant,

    // Controller
    output logic     ddr_valid,
    input  logic     ddr_ready,
    output ddr_req_t ddr_req,

    // BIST eligible this cycle and stage room
    output logic stage_room,
    output logic bist_request
);

  // ==========================================================================
  // Eligibility
  // ==========================================================================
  logic                     out_room;
  logic [        PORTS-1:0] mission_request;
  logic [        PORTS-1:0] mission_grant;
  logic [        PORTS-1:0] mission_eligible;
  logic [        PORTS-1:0] mission_counted;

  // Controller stage seen by the arbiter
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic [        PORTS-1:0] port_held;
  logic [        PORTS-1:0] port_taken;
  logic [        PORTS-1:0] port_forward;
  logic [        PORTS-1:0] port_counted;

  assign bist_request = bist_valid && bist_allowed && bist_room && out_room;
  assign stage_room   = out_room;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign mission_request[p] = mission_valid[p] && seq_room[p]
        && (mission_refuse[p] ? local_room[p] : (out_room && forward_room));
    assign mission_eligible[p] = mission_valid[p] && seq_room[p]
        && (local_room[p] || !mission_refuse[p]);
    assign mission_counted[p] = seq_room[p]
        && (mission_refuse[p] ? local_room[p] : (ddr_ready && forward_room));
    assign forward_grant[p] = mission_grant[p] && !mission_refuse[p];
    assign local_grant[p] = mission_grant[p] && mission_refuse[p];
  end

  ow_share_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .weight          (weight),
      .bist_request    (bist_request),
      .mission_valid   (mission_valid),
      .mission_eligible(mission_eligible),
      .mission_counted (mission_counted),
      .mission_request (mission_request),
      .bist_grant      (bist_grant),
      .mission_grant   (mission_grant),
      .stage_count     (stage_count),
      .port_held       (port_held),
      .port_taken      (port_taken),
      .port_forward    (port_forward),
      .port_counted    (port_counted)
  );

  // ==========================================================================
  // Downstream request
  // ==========================================================================
  ddr_req_t bist_req;
  ddr_req_t grant_req;
  logic     grant_valid;

  assign bist_req = '{
          id: {SRC_BIST, bist_id},
          addr: bist_addr,
          len: 8'd0,
          size: SIZE_BEAT,
          burst: BURST_INCR,
          lock: 1'b0,
          cache: 4'd0,
          prot: 3'd0,
          qos: 4'd0,
          raw: 1'b1
      };

  always_comb begin
    grant_req = bist_req;
    for (int p = 0; p < PORTS; p++) begin
      if (forward_grant[p]) begin
        grant_req = '{
            id: {
              ((p == PORT_TM) ? SRC_TM : SRC_CPU),
              (LOCAL_ID_W - MISSION_ID_W)'(0),
              mission_head[p].id
            },
            addr: mission_head[p].addr,
            len: mission_head[p].len,
            size: mission_head[p].size,
            burst: mission_head[p].burst,
            lock: mission_head[p].lock,
            cache: mission_head[p].cache,
            prot: mission_head[p].prot,
            qos: mission_head[p].qos,
            raw: 1'b0
        };
      end
    end
  end

  assign grant_valid = bist_grant || |forward_grant;

  ow_eb #(
      .WIDTH($bits(ddr_req_t))
  ) u_out_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (out_room),
      .in_data  (grant_req),
      .out_valid(ddr_valid),
      .out_ready(ddr_ready),
      .out_data (ddr_req)
  );

  // ==========================================================================
  // Stage contents
  // ==========================================================================
  // The main slot drives the controller and the skid slot is full while the
  // stage refuses input. Each port counts its own fragments in the stage,
  // known by the source field of the controller ID.
  logic [SRC_W-1:0] ddr_source;

  assign ddr_source  = ddr_req.id[DDR_ID_W-1-:SRC_W];
  assign stage_count = STAGE_COUNT_W'(ddr_valid) + STAGE_COUNT_W'(!out_room);

  for (genvar p = 0; p < PORTS; p++) begin : g_stage
    logic [STAGE_COUNT_W-1:0] held_count;

    assign port_taken[p] = ddr_valid && ddr_ready
        && (ddr_source == ((p == PORT_TM) ? SRC_TM : SRC_CPU));
    assign port_held[p] = held_count != '0;
    assign port_forward[p] = mission_valid[p] && !mission_refuse[p];
    assign port_counted[p] = ddr_ready && forward_room && (port_held[p] || seq_room[p]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_count <= '0;
      end else begin
        held_count <= held_count + STAGE_COUNT_W'(forward_grant[p]) - STAGE_COUNT_W'(port_taken[p]);
      end
    end
  end

  // The fragment position matters to the trackers only
  logic [PORTS-1:0] unused_last_fragment;

  for (genvar p = 0; p < PORTS; p++) begin : g_unused
    assign unused_last_fragment[p] = mission_head[p].last_fragment;
  end

endmodule
