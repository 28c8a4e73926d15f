// ============================================================================
// ow_share_resp.sv : response routing and local answers of both channels
// ============================================================================

module ow_share_resp
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Controller responses from their stages
    input  logic   ddr_r_valid,
    output logic   ddr_r_ready,
    input  ddr_r_t ddr_r,
    input  logic   ddr_b_valid,
    output logic   ddr_b_ready,
    input  ddr_b_t ddr_b,

    // BIST IDs
    input  logic [ READ_IDS-1:0] bist_read_outstanding,
    input  logic [WRITE_IDS-1:0] bist_write_outstanding,
    input  logic                 bist_flush,
    output logic                 r_bist_deliver,
    output logic                 r_bist_retire,
    output logic [BIST_ID_W-1:0] r_bist_id,
    output logic                 b_bist_deliver,
    output logic                 b_bist_retire,
    output logic [BIST_ID_W-1:0] b_bist_id,
    output logic                 r_stray,
    output logic                 b_stray,

    // Refused heads and the per-ID counts of their ports
    input  logic         [PORTS-1:0]                                      ar_local_grant,
    input  mission_req_t [PORTS-1:0]                                      ar_head,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_issue_seq,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_complete_seq,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0]                    ar_complete_last,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0]                    ar_forwarded,
    input  logic         [PORTS-1:0]                                      aw_local_grant,
    input  mission_req_t [PORTS-1:0]                                      aw_head,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_issue_seq,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_complete_seq,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0]                    b_complete_last,
    input  logic         [PORTS-1:0][ MISSION_IDS-1:0]                    aw_forwarded,
    input  logic         [      1:0]                                      refuse_resp,
    output logic         [PORTS-1:0]                                      r_local_room,
    output logic         [PORTS-1:0]                                      b_local_room,
    output logic         [PORTS-1:0]                                      r_local_waiting,
    output logic         [PORTS-1:0]                                      b_local_waiting,
    output logic                                                          r_ctrl_untaken,
    output logic                                                          b_ctrl_untaken,
    output logic         [PORTS-1:0][LOCAL_SLOT_W-1:0]                    b_free_slot,
    input  logic         [PORTS-1:0]                                      local_w_done,
    input  logic         [PORTS-1:0][LOCAL_SLOT_W-1:0]                    local_w_slot,

    // Port responses
    output logic       [PORTS-1:0] r_valid,
    input  logic       [PORTS-1:0] r_ready,
    output mission_r_t [PORTS-1:0] r_beat,
    output logic       [PORTS-1:0] b_valid,
    input  logic       [PORTS-1:0] b_ready,
    output mission_b_t [PORTS-1:0] b_beat,

    // Completions
    output logic [PORTS-1:0]                   r_ctrl_done,
    output logic [PORTS-1:0][MISSION_ID_W-1:0] r_ctrl_done_id,
    output logic [PORTS-1:0]                   r_local_done,
    output logic [PORTS-1:0][MISSION_ID_W-1:0] r_local_done_id,
    output logic [PORTS-1:0]                   b_ctrl_done,
    output logic [PORTS-1:0][MISSION_ID_W-1:0] b_ctrl_done_id,
    output logic [PORTS-1:0]                   b_local_done,
    output logic [PORTS-1:0][MISSION_ID_W-1:0] b_local_done_id
);

  // The check bytes go to the BIST response register only
  logic [AXI_CHECK_W-1:0] unused_check;

  assign unused_check = ddr_r.check;

  // ==========================================================================
  // Read responses
  // ==========================================================================
  logic [       PORTS-1:0] r_route_valid;
  logic [       PORTS-1:0] r_route_ready;
  logic [MISSION_ID_W-1:0] r_route_id;

  ow_share_route #(
      .BIST_IDS(READ_IDS)
  ) u_r_route (
      .in_valid        (ddr_r_valid),
      .in_ready        (ddr_r_ready),
      .in_id           (ddr_r.id),
      .in_last         (ddr_r.last),
      .bist_outstanding(bist_read_outstanding),
      .bist_flush      (bist_flush),
      .bist_valid      (r_bist_deliver),
      .bist_retire     (r_bist_retire),
      .bist_id         (r_bist_id),
      .port_forwarded  (ar_forwarded),
      .port_valid      (r_route_valid),
      .port_ready      (r_route_ready),
      .port_id         (r_route_id),
      .stray           (r_stray)
  );

  // Controller head stopped by a port beat the initiator leaves untaken
  assign r_ctrl_untaken = |(r_route_valid & ~r_route_ready & r_valid & ~r_ready);

  for (genvar p = 0; p < PORTS; p++) begin : g_r_local
    logic [LOCAL_SLOT_W-1:0] r_free_slot_unused;

    ow_share_local #(
        .READ  (1'b1),
        .DATA_W(AXI_DATA_W)
    ) u_r_local (
        .clk          (clk),
        .rst_n        (rst_n),
        .accept_valid (ar_local_grant[p]),
        .accept_id    (ar_head[p].id),
        .accept_seq   (ar_issue_seq[p][ar_head[p].id]),
        .accept_len   (ar_head[p].len),
        .accept_last  (ar_head[p].last_fragment),
        .accept_resp  (refuse_resp),
        .room         (r_local_room[p]),
        .waiting      (r_local_waiting[p]),
        .free_slot    (r_free_slot_unused),
        .w_done       (1'b0),
        .w_done_slot  ('0),
        .complete_seq (ar_complete_seq[p]),
        .complete_last(ar_complete_last[p]),
        .ctrl_valid   (r_route_valid[p]),
        .ctrl_ready   (r_route_ready[p]),
        .ctrl_id      (r_route_id),
        .ctrl_resp    (ddr_r.resp),
        .ctrl_last    (ddr_r.last),
        .ctrl_data    (ddr_r.data),
        .out_valid    (r_valid[p]),
        .out_ready    (r_ready[p]),
        .out_id       (r_beat[p].id),
        .out_resp     (r_beat[p].resp),
        .out_last     (r_beat[p].last),
        .out_data     (r_beat[p].data),
        .ctrl_done    (r_ctrl_done[p]),
        .ctrl_done_id (r_ctrl_done_id[p]),
        .local_done   (r_local_done[p]),
        .local_done_id(r_local_done_id[p])
    );
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  logic [       PORTS-1:0] b_route_valid;
  logic [       PORTS-1:0] b_route_ready;
  logic [MISSION_ID_W-1:0] b_route_id;

  ow_share_route #(
      .BIST_IDS(WRITE_IDS)
  ) u_b_route (
      .in_valid        (ddr_b_valid),
      .in_ready        (ddr_b_ready),
      .in_id           (ddr_b.id),
      .in_last         (1'b1),
      .bist_outstanding(bist_write_outstanding),
      .bist_flush      (bist_flush),
      .bist_valid      (b_bist_deliver),
      .bist_retire     (b_bist_retire),
      .bist_id         (b_bist_id),
      .port_forwarded  (aw_forwarded),
      .port_valid      (b_route_valid),
      .port_ready      (b_route_ready),
      .port_id         (b_route_id),
      .stray           (b_stray)
  );

  assign b_ctrl_untaken = |(b_route_valid & ~b_route_ready & b_valid & ~b_ready);

  for (genvar p = 0; p < PORTS; p++) begin : g_b_local
    logic unused_last;
    logic unused_data;

    ow_share_local #(
        .READ  (1'b0),
        .DATA_W(1)
    ) u_b_local (
        .clk          (clk),
        .rst_n        (rst_n),
        .accept_valid (aw_local_grant[p]),
        .accept_id    (aw_head[p].id),
        .accept_seq   (aw_issue_seq[p][aw_head[p].id]),
        .accept_len   (8'd0),
        .accept_last  (aw_head[p].last_fragment),
        .accept_resp  (refuse_resp),
        .room         (b_local_room[p]),
        .waiting      (b_local_waiting[p]),
        .free_slot    (b_free_slot[p]),
        .w_done       (local_w_done[p]),
        .w_done_slot  (local_w_slot[p]),
        .complete_seq (aw_complete_seq[p]),
        .complete_last(b_complete_last[p]),
        .ctrl_valid   (b_route_valid[p]),
        .ctrl_ready   (b_route_ready[p]),
        .ctrl_id      (b_route_id),
        .ctrl_resp    (ddr_b.resp),
        .ctrl_last    (1'b1),
        .ctrl_data    (1'b0),
        .out_valid    (b_valid[p]),
        .out_ready    (b_ready[p]),
        .out_id       (b_beat[p].id),
        .out_resp     (b_beat[p].resp),
        .out_last     (unused_last),
        .out_data     (unused_data),
        .ctrl_done    (b_ctrl_done[p]),
        .ctrl_done_id (b_ctrl_done_id[p]),
        .local_done   (b_local_done[p]),
        .local_done_id(b_local_done_id[p])
    );
  end

endmodule
