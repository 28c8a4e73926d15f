// ============================================================================
// ow_share_chk.sv : handshake, ordering and bound checks of ow_share
// ============================================================================

module ow_share_chk
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Controller requests
    input logic                   ddr_arvalid,
    input logic                   ddr_arready,
    input logic [   DDR_ID_W-1:0] ddr_arid,
    input logic [ AXI_ADDR_W-1:0] ddr_araddr,
    input logic [            7:0] ddr_arlen,
    input logic                   ddr_awvalid,
    input logic                   ddr_awready,
    input logic [   DDR_ID_W-1:0] ddr_awid,
    input logic [ AXI_ADDR_W-1:0] ddr_awaddr,
    input logic [            7:0] ddr_awlen,
    input logic                   ddr_wvalid,
    input logic                   ddr_wready,
    input logic                   ddr_wlast,
    input logic [AXI_CHECK_W-1:0] ddr_wuser,

    // Port responses
    input logic [PORTS-1:0]                   port_rvalid,
    input logic [PORTS-1:0]                   port_rready,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] port_rid,
    input logic [PORTS-1:0]                   port_rlast,
    input logic [PORTS-1:0]                   port_bvalid,
    input logic [PORTS-1:0]                   port_bready,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] port_bid,

    // BIST side
    input logic                 bist_r_valid,
    input logic                 bist_r_ready,
    input logic                 bist_b_valid,
    input logic                 bist_b_ready,
    input logic                 bist_ar_grant,
    input logic [BIST_ID_W-1:0] bist_ar_id,
    input logic                 bist_aw_grant,
    input logic [BIST_ID_W-1:0] bist_aw_id,
    input logic [ READ_IDS-1:0] bist_read_outstanding,
    input logic [WRITE_IDS-1:0] bist_write_outstanding,

    // Arbiters
    input logic [PORTS-1:0] ar_request,
    input logic [PORTS-1:0] aw_request,
    input logic             ar_last_bist,
    input logic             aw_last_bist,
    input logic [PORTS-1:0] ar_valid,
    input logic [PORTS-1:0] aw_valid,
    input logic [PORTS-1:0] aw_present,
    input logic [PORTS-1:0] ar_grant,
    input logic [PORTS-1:0] aw_grant,
    input logic [PORTS-1:0] ar_seq_room,
    input logic [PORTS-1:0] aw_seq_room,
    input logic [PORTS-1:0] r_local_room,
    input logic [PORTS-1:0] b_local_room,
    input logic [PORTS-1:0] refuse,
    input logic             worder_room,

    // Queues and counts
    input logic [         PORTS-1:0][       CREDIT_W-1:0] w_credit,
    input logic [         PORTS-1:0][DISPOSE_COUNT_W-1:0] dispose_count,
    input logic [WORDER_COUNT_W-1:0]                      worder_count,
    input logic [BIST_W_COUNT_W-1:0]                      bist_data_count,
    input logic [         PORTS-1:0]                      r_ctrl_done,
    input logic [         PORTS-1:0][   MISSION_ID_W-1:0] r_ctrl_done_id,
    input logic [         PORTS-1:0][    MISSION_IDS-1:0] ar_forwarded,
    input logic [         PORTS-1:0]                      b_ctrl_done,
    input logic [         PORTS-1:0][   MISSION_ID_W-1:0] b_ctrl_done_id,
    input logic [         PORTS-1:0][    MISSION_IDS-1:0] aw_forwarded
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

  // Counted cycles a waiting head may see before its grant
  localparam int unsigned WAIT_BOUND = 12;

  // ==========================================================================
  // Controller handshakes
  // ==========================================================================
  ow_chk_handshake #(
      .WIDTH(DDR_ID_W + AXI_ADDR_W + 8)
  ) u_ddr_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ddr_arvalid),
      .ready(ddr_arready),
      .data ({ddr_arid, ddr_araddr, ddr_arlen})
  );

  ow_chk_handshake #(
      .WIDTH(DDR_ID_W + AXI_ADDR_W + 8)
  ) u_ddr_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ddr_awvalid),
      .ready(ddr_awready),
      .data ({ddr_awid, ddr_awaddr, ddr_awlen})
  );

  ow_chk_handshake #(
      .WIDTH(1 + AXI_CHECK_W)
  ) u_ddr_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ddr_wvalid),
      .ready(ddr_wready),
      .data ({ddr_wlast, ddr_wuser})
  );

  // ==========================================================================
  // Port handshakes
  // ==========================================================================
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    ow_chk_handshake #(
        .WIDTH(MISSION_ID_W + 1)
    ) u_r (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(port_rvalid[p]),
        .ready(port_rready[p]),
        .data ({port_rid[p], port_rlast[p]})
    );

    ow_chk_handshake #(
        .WIDTH(MISSION_ID_W)
    ) u_b (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(port_bvalid[p]),
        .ready(port_bready[p]),
        .data (port_bid[p])
    );

    // First W beats ahead of their AW stay inside the two-slot W stage
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) w_credit[p] <= CREDIT_W'(2))
    else $error("port %0d W credit %0d", p, w_credit[p]);

    a_dispose_room :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        aw_present[p] && (w_credit[p] != '0) |-> 32'(dispose_count[p]) < DISPOSE_DEPTH)
    else $error("port %0d disposition queue full", p);

    // Controller responses only for forwarded IDs
    a_r_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        r_ctrl_done[p] |-> ar_forwarded[p][r_ctrl_done_id[p]])
    else $error("port %0d R completion without forwarded read", p);

    a_b_forwarded :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        b_ctrl_done[p] |-> aw_forwarded[p][b_ctrl_done_id[p]])
    else $error("port %0d B completion without forwarded write", p);

    a_ar_room :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ar_grant[p] |-> ar_seq_room[p])
    else $error("port %0d AR granted at the outstanding limit", p);

    a_aw_room :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) aw_grant[p] |-> aw_seq_room[p])
    else $error("port %0d AW granted at the outstanding limit", p);

    // ========================================================================
    // Wait bound
    // ========================================================================
    // A head that can be granted counts the cycles with the controller ready
    // (and, for AW, write-order room) until its grant.
    logic       ar_waiting;
    logic       aw_waiting;
    logic [4:0] ar_wait;
    logic [4:0] aw_wait;

    assign ar_waiting = ar_valid[p] && ar_seq_room[p] && (!refuse[p] || r_local_room[p]);
    assign aw_waiting = aw_valid[p] && aw_seq_room[p] && (!refuse[p] || b_local_room[p]);

    always_ff @(posedge clk) begin
      if (!rst_n || !ar_waiting || ar_grant[p]) begin
        ar_wait <= '0;
      end else if (ddr_arready || refuse[p]) begin
        ar_wait <= ar_wait + 1'b1;
      end
      if (!rst_n || !aw_waiting || aw_grant[p]) begin
        aw_wait <= '0;
      end else if ((ddr_awready && worder_room) || refuse[p]) begin
        aw_wait <= aw_wait + 1'b1;
      end
    end

    a_ar_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ar_wait < 5'(WAIT_BOUND))
    else $error("port %0d AR waited %0d counted cycles", p, ar_wait);

    a_aw_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) aw_wait < 5'(WAIT_BOUND))
    else $error("port %0d AW waited %0d counted cycles", p, aw_wait);
  end

  // ==========================================================================
  // BIST
  // ==========================================================================
  a_bist_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) bist_r_valid |-> bist_r_ready)
  else $error("BIST R beat not taken");

  a_bist_b_taken :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) bist_b_valid |-> bist_b_ready)
  else $error("BIST B beat not taken");

  a_bist_read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_ar_grant |-> !bist_read_outstanding[bist_ar_id])
  else $error("BIST read ID %0d issued twice", bist_ar_id);

  a_bist_write_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_aw_grant |-> (bist_aw_id < BIST_ID_W'(WRITE_IDS))
      && !bist_write_outstanding[bist_aw_id[WRITE_ID_W-1:0]])
  else $error("BIST write ID %0d out of range or issued twice", bist_aw_id);

  a_ar_bist_alternates :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_ar_grant && (ar_request != '0) |-> !ar_last_bist)
  else $error("BIST granted twice in a row on AR while a mission waits");

  a_aw_bist_alternates :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_aw_grant && (aw_request != '0) |-> !aw_last_bist)
  else $error("BIST granted twice in a row on AW while a mission waits");

  a_worder_depth :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) 32'(worder_count) <= WORDER_DEPTH)
  else $error("write-order queue over depth");

  a_bist_data_depth :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) 32'(bist_data_count) <= BIST_W_DEPTH)
  else $error("BIST write data queue over depth");

endmodule
