// ============================================================================
// ow_share_route.sv : controller response routing by source
// ============================================================================

module ow_share_route
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned BIST_IDS = READ_IDS
) (
    // Controller response at the head of its input stage
    input  logic                in_valid,
    output logic                in_ready,
    input  logic [DDR_ID_W-1:0] in_id,
    input  logic                in_last,

    // BIST, always taken
    input  logic [ BIST_IDS-1:0] bist_outstanding,
    input  logic                 bist_flush,
    output logic                 bist_valid,
    output logic                 bist_retire,
    output logic [BIST_ID_W-1:0] bist_id,

    // Mission ports
    input  logic [       PORTS-1:0][MISSION_IDS-1:0] port_forwarded,
    output logic [       PORTS-1:0]                  port_valid,
    input  logic [       PORTS-1:0]                  port_ready,
    output logic [MISSION_ID_W-1:0]                  port_id,

    // Dropped
    output logic stray
);

  localparam int unsigned BIST_INDEX_W = $clog2(BIST_IDS);

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [     SRC_W-1:0] source;
  logic [LOCAL_ID_W-1:0] local_id;
  logic                  bist_known;
  logic [     PORTS-1:0] port_known;

  assign source   = in_id[DDR_ID_W-1-:SRC_W];
  assign local_id = in_id[LOCAL_ID_W-1:0];
  assign bist_id  = local_id;
  assign port_id  = local_id[MISSION_ID_W-1:0];

  always_comb begin
    bist_known = 1'b0;
    if (source == SRC_BIST && (32'(local_id) < BIST_IDS)) begin
      bist_known = bist_outstanding[local_id[BIST_INDEX_W-1:0]];
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    localparam logic [SRC_W-1:0] PORT_SOURCE = (p == PORT_TM) ? SRC_TM : SRC_CPU;

    assign port_known[p] = (source == PORT_SOURCE)
        && (local_id[LOCAL_ID_W-1:MISSION_ID_W] == '0)
        && port_forwarded[p][port_id];
    assign port_valid[p] = in_valid && port_known[p];
  end

  // ==========================================================================
  // Steering
  // ==========================================================================
  assign stray       = in_valid && !bist_known && (port_known == '0);
  assign bist_valid  = in_valid && bist_known && !bist_flush;
  assign bist_retire = in_valid && bist_known && in_last;
  assign in_ready    = stray || bist_known || |(port_known & port_ready);

endmodule
