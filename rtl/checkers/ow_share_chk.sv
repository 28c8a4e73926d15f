// ============================================================================
// ow_share_chk.sv : handshake, ordering and bound checks of ow_share
// ============================================================================

module ow_share_chk
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned LANES    = 6,
    parameter int unsigned BUCKET_W = 12
) (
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

    // Port W handshake and responses
    input logic [PORTS-1:0]                   port_wvalid,
    input logic [PORTS-1:0]                   port_wready,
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
    input logic [PORTS-1:0] ar_valid,
    input logic [PORTS-1:0] aw_valid,
    input logic [PORTS-1:0] aw_present,
    input logic [PORTS-1:0] ar_grant,
    input logic [PORTS-1:0] aw_grant,
    input logic [PORTS-1:0] ar_seq_room,
    input logic [PORTS-1:0] aw_seq_room,
    input logic [PORTS-1:0] r_local_room,
    input logic [PORTS-1:0] b_local_room,
    input logic [PORTS-1:0] r_local_waiting,
    input logic [PORTS-1:0] b_local_waiting,
    input logic             r_ctrl_untaken,
    input logic             b_ctrl_untaken,
    input logic             ar_stage_room,
    input logic             aw_stage_room,
    input logic             worder_head_valid,
    input logic [SRC_W-1:0] worder_head_tag,
    input logic [PORTS-1:0] ar_refuse,
    input logic [PORTS-1:0] aw_refuse,
    input logic [PORTS-1:0] ar_forward_grant,
    input logic [PORTS-1:0] aw_forward_grant,
    input logic [PORTS-1:0] ar_local_grant,
    input logic [PORTS-1:0] aw_local_grant,
    input logic             worder_room,

    // Queues and counts
    input logic [         PORTS-1:0][                7:0] aw_len,
    input logic [         PORTS-1:0]                      w_taken,
    input logic [         PORTS-1:0][       CREDIT_W-1:0] w_credit,
    input logic [         PORTS-1:0][DISPOSE_COUNT_W-1:0] dispose_count,
    input logic [WORDER_COUNT_W-1:0]                      worder_count,
    input logic [BIST_W_COUNT_W-1:0]                      bist_data_count,
    input logic [         PORTS-1:0]                      r_ctrl_done,
    input logic [         PORTS-1:0][   MISSION_ID_W-1:0] r_ctrl_done_id,
    input logic [         PORTS-1:0][    MISSION_IDS-1:0] ar_forwarded,
    input logic [         PORTS-1:0]                      b_ctrl_done,
    input logic [         PORTS-1:0][   MISSION_ID_W-1:0] b_ctrl_done_id,
    input logic [         PORTS-1:0][    MISSION_IDS-1:0] aw_forwarded,

    // Windows, drain and hold
    input logic                                                                  offline,
    input window_t [WINDOWS-1:0]                                                 windows,
    input logic                                                                  commit,
    input logic    [WINDOWS-1:0]                                                 changed,
    input logic    [WINDOWS-1:0]                                                 held,
    input window_t [WINDOWS-1:0]                                                 held_windows,
    input logic    [WINDOWS-1:0]                                                 draining,
    input logic    [        1:0][ PORTS-1:0][MISSION_IDS-1:0][OUTSTANDING_W-1:0] drain_count,
    input logic    [WINDOWS-1:0]                                                 release_hold,
    input logic    [WINDOWS-1:0]                                                 windows_busy,
    input logic                                                                  engine_idle,
    input logic                                                                  soft_reset,
    input logic                                                                  soft_reset_busy,
    input logic                                                                  bist_outstanding,
    input logic                                                                  bist_ar_valid,
    input logic                                                                  bist_aw_valid,
    input logic                                                                  stage_ar_valid,
    input logic                                                                  stage_aw_valid,
    input logic    [        1:0]                                                 stage_allowed,
    input logic    [  LANES-1:0][RANK_W-1:0]                                     lane_rank,
    input logic    [  LANES-1:0][ ROW_W-1:0]                                     lane_row,

    input logic [PORTS-1:0][MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_outstanding,
    input logic [PORTS-1:0][MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_outstanding,

    // Token bucket
    input logic [BUCKET_W-1:0] bucket_level,
    input logic                ar_bist_eligible,
    input logic                aw_bist_eligible,
    input logic                refill_held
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

  // Counted cycles a waiting head may see before its grant, and the counted
  // wait at which a head alone holds the BIST back
  localparam int unsigned WAIT_BOUND = 12;
  localparam int unsigned HOLD_AT = 11;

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

    logic       ar_local;
    logic       aw_local;

    assign ar_local   = ar_refuse[p];
    assign aw_local   = aw_refuse[p];
    assign ar_waiting = ar_valid[p] && ar_seq_room[p] && !(ar_local && !r_local_room[p]);
    assign aw_waiting = aw_valid[p] && aw_seq_room[p] && !(aw_local && !b_local_room[p]);

    always_ff @(posedge clk) begin
      if (!rst_n || !ar_waiting || ar_grant[p]) begin
        ar_wait <= '0;
      end else if (ddr_arready || ar_local) begin
        ar_wait <= ar_wait + 1'b1;
      end
      if (!rst_n || !aw_waiting || aw_grant[p]) begin
        aw_wait <= '0;
      end else if ((ddr_awready && worder_room) || aw_local) begin
        aw_wait <= aw_wait + 1'b1;
      end
    end

    a_ar_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) ar_wait < 5'(WAIT_BOUND))
    else $error("port %0d AR waited %0d counted cycles", p, ar_wait);

    a_aw_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) aw_wait < 5'(WAIT_BOUND))
    else $error("port %0d AW waited %0d counted cycles", p, aw_wait);

    a_ar_bist_slack :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        bist_ar_grant && ar_waiting |-> ar_wait < 5'(HOLD_AT))
    else $error("BIST granted on AR with port %0d head at %0d counted cycles", p, ar_wait);

    a_aw_bist_slack :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        bist_aw_grant && aw_waiting |-> aw_wait < 5'(HOLD_AT))
    else $error("BIST granted on AW with port %0d head at %0d counted cycles", p, aw_wait);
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


  a_worder_depth :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) 32'(worder_count) <= WORDER_DEPTH)
  else $error("write-order queue over depth");

  a_bist_data_depth :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) 32'(bist_data_count) <= BIST_W_DEPTH)
  else $error("BIST write data queue over depth");

  // ==========================================================================
  // Firewall and BIST window check
  // ==========================================================================
  // Rank and row of each mission lane against the windows of the cycle
  localparam int unsigned MISSION_LANES = 4;
  localparam logic [BUCKET_W-1:0] BUCKET_ONE = BUCKET_W'(256);
  localparam logic [BUCKET_W-1:0] BUCKET_MAX = BUCKET_W'(2048);

  logic [MISSION_LANES-1:0] lane_closed;

  always_comb begin
    for (int lane = 0; lane < MISSION_LANES; lane++) begin
      lane_closed[lane] = 1'b0;
      for (int w = 0; w < WINDOWS; w++) begin
        if (windows[w].valid && (lane_rank[lane] == windows[w].rank)
            && (lane_row[lane] >= windows[w].row_first)
            && (lane_row[lane] <= windows[w].row_last)) begin
          lane_closed[lane] = 1'b1;
        end
        if (held[w] && (lane_rank[lane] == held_windows[w].rank)
            && (lane_row[lane] >= held_windows[w].row_first)
            && (lane_row[lane] <= held_windows[w].row_last)) begin
          lane_closed[lane] = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_firewall
    a_ar_not_into_window :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !offline && ar_forward_grant[p] |-> !lane_closed[2*p])
    else $error("port %0d AR fragment forwarded into a closed window", p);

    a_aw_not_into_window :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !offline && aw_forward_grant[p] |-> !lane_closed[2*p+1])
    else $error("port %0d AW fragment forwarded into a closed window", p);

    a_ar_refused_in_window :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !offline && ar_local_grant[p] |-> lane_closed[2*p])
    else $error("port %0d AR fragment refused outside every closed window", p);

    a_aw_refused_in_window :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        !offline && aw_local_grant[p] |-> lane_closed[2*p+1])
    else $error("port %0d AW fragment refused outside every closed window", p);
  end

  // A BIST grant takes the stage head, decided on its stored hits in the
  // BIST set of the grant cycle
  a_bist_ar_decided :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_ar_grant |-> stage_ar_valid && (offline || stage_allowed[0]))
  else $error("BIST AR granted with no head in the BIST set");

  a_bist_aw_decided :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_aw_grant |-> stage_aw_valid && (offline || stage_allowed[1]))
  else $error("BIST AW granted with no head in the BIST set");

  // ==========================================================================
  // Hold and drain
  // ==========================================================================
  a_held_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      commit |-> (changed & held) == '0)
  else $error("commit changed window still held, mask %b", changed & held);

  a_commit_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      commit |-> draining == '0)
  else $error("commit during a drain");

  // A held slot is released when no op of the engine belongs to its window
  // (outside a soft reset), or when the whole BIST is idle. With a BIST
  // request presented, only the first may apply, because that request
  // belongs to a busy window.
  for (genvar w = 0; w < WINDOWS; w++) begin : g_release
    logic window_free;
    logic bist_idle;

    assign window_free = !windows_busy[w] && !soft_reset && !soft_reset_busy;
    assign bist_idle   = !bist_outstanding && engine_idle;

    a_release_rule :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        release_hold[w] == (window_free || bist_idle))
    else $error("held slot %0d release %b against the rule", w, release_hold[w]);

    a_release_quiet :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        release_hold[w] && held[w] && (bist_ar_valid || bist_aw_valid) |-> window_free)
    else $error("held slot %0d released with a BIST request waiting", w);
  end

  for (genvar c = 0; c < 2; c++) begin : g_drain_channel
    for (genvar p = 0; p < PORTS; p++) begin : g_drain_port
      for (genvar id = 0; id < MISSION_IDS; id++) begin : g_drain_id
        logic [OUTSTANDING_W-1:0] forward_count;
        logic [OUTSTANDING_W-1:0] last_count;
        logic                     last_commit;

        assign forward_count = (c == 0) ? ar_outstanding[p][id] : aw_outstanding[p][id];

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            last_count  <= '0;
            last_commit <= 1'b0;
          end else begin
            last_count  <= drain_count[c][p][id];
            last_commit <= commit;
          end
        end

        a_drain_no_wrap :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
            !last_commit |-> drain_count[c][p][id] <= last_count)
        else $error("drain count %0d/%0d/%0d went up", c, p, id);

        a_drain_within_forward :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
            drain_count[c][p][id] <= forward_count)
        else $error("drain count %0d/%0d/%0d above its forward count", c, p, id);
      end
    end
  end

  // ==========================================================================
  // Token bucket
  // ==========================================================================
  logic [BUCKET_W:0] bucket_spend;

  assign bucket_spend = (BUCKET_W + 1)'(bist_ar_grant) * (BUCKET_W + 1)'(BUCKET_ONE)
      + (BUCKET_W + 1)'(bist_aw_grant) * (BUCKET_W + 1)'(BUCKET_ONE);

  // W beats per port: taken from the initiator, claimed by AW grants, and
  // passed on from the port's W registers
  localparam int unsigned W_COUNT_W = 16;

  logic [PORTS-1:0][W_COUNT_W-1:0] w_entered;
  logic [PORTS-1:0][W_COUNT_W-1:0] w_claimed;
  logic [PORTS-1:0][W_COUNT_W-1:0] w_left;
  logic [PORTS-1:0][W_COUNT_W-1:0] w_balance;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        w_entered[p] <= '0;
        w_claimed[p] <= '0;
        w_left[p]    <= '0;
      end else begin
        w_entered[p] <= w_entered[p] + W_COUNT_W'(port_wvalid[p] && port_wready[p]);
        w_claimed[p] <= w_claimed[p] + (aw_grant[p] ? (W_COUNT_W'(aw_len[p]) + 1'b1) : '0);
        w_left[p]    <= w_left[p] + W_COUNT_W'(w_taken[p]);
      end
    end
  end

  // Heads that hold back the idle refill, from the port signals
  logic             controller_w_held;
  logic [PORTS-1:0] initiator_w_held;
  logic [PORTS-1:0] due_w_held;
  logic             next_w_withheld;
  logic             next_w_was_withheld;
  logic [PORTS-1:0] r_untaken;
  logic [PORTS-1:0] b_untaken;
  logic [PORTS-1:0] ar_holds_refill;
  logic [PORTS-1:0] aw_holds_refill;

  assign controller_w_held = ddr_wvalid && !ddr_wready;

  // The ID limit and local responder terms see held back W one cycle late
  always_ff @(posedge clk) begin
    next_w_was_withheld <= rst_n && next_w_withheld;
  end

  always_comb begin
    // A head lacks its first beat while no beat waits unclaimed. The W beats
    // due next are held back only while the port's oldest granted fragment
    // has none of its beats in the port.
    for (int p = 0; p < PORTS; p++) begin
      w_balance[p] = w_entered[p] - w_claimed[p];
      initiator_w_held[p] = port_wready[p] && !port_wvalid[p]
          && (w_balance[p][W_COUNT_W-1] || (w_balance[p] == '0));
      due_w_held[p] = port_wready[p] && !port_wvalid[p]
          && (w_entered[p] == w_left[p]) && (w_left[p] != w_claimed[p]);
    end
    next_w_withheld = worder_head_valid
        && (((worder_head_tag == SRC_TM) && due_w_held[PORT_TM])
        || ((worder_head_tag == SRC_CPU) && due_w_held[PORT_CPU]));

    for (int p = 0; p < PORTS; p++) begin
      r_untaken[p] = (port_rvalid[p] && !port_rready[p]) || r_ctrl_untaken;
      b_untaken[p] = (port_bvalid[p] && !port_bready[p]) || b_ctrl_untaken;

      ar_holds_refill[p] = ar_valid[p] && (ar_seq_room[p] || !r_untaken[p]);
      if (!ar_refuse[p] && !ar_stage_room) begin
        ar_holds_refill[p] &= !r_ctrl_untaken;
      end
      if (ar_refuse[p] && !r_local_room[p]) begin
        ar_holds_refill[p] &= r_local_waiting[p] && !r_untaken[p];
      end

      aw_holds_refill[p] = aw_present[p];
      if (!aw_valid[p]) begin
        aw_holds_refill[p] &= controller_w_held && !initiator_w_held[p];
      end
      if (!aw_refuse[p] && !worder_room) begin
        aw_holds_refill[p] &= controller_w_held;
      end
      if (!aw_refuse[p] && !aw_stage_room) begin
        aw_holds_refill[p] &= !b_ctrl_untaken && (controller_w_held || !next_w_withheld);
      end
      if (!aw_seq_room[p]) begin
        aw_holds_refill[p] &= !b_untaken[p] && !initiator_w_held[p]
            && !(next_w_was_withheld && !controller_w_held);
      end
      if (aw_refuse[p] && !b_local_room[p]) begin
        aw_holds_refill[p] &= b_local_waiting[p] && !b_untaken[p] && !initiator_w_held[p]
            && !(next_w_was_withheld && !controller_w_held);
      end
    end
  end

  a_refill_held :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      refill_held == ((ar_holds_refill != '0) || (aw_holds_refill != '0)))
  else $error("refill held %b against the port heads", refill_held);

  a_bucket_max :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bucket_level <= BUCKET_MAX)
  else $error("bucket level 0x%0h above eight tokens", bucket_level);

  // Below two tokens an eligible BIST read keeps the BIST write out of AW
  a_bucket_read_first :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !offline && (bucket_level < 2 * BUCKET_ONE) && ar_bist_eligible |-> !aw_bist_eligible)
  else $error("BIST write eligible beside a BIST read with less than two tokens");

  a_bucket_covers_grants :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      !offline |-> bucket_spend <= (BUCKET_W + 1)'(bucket_level))
  else $error("BIST grants beyond the bucket level 0x%0h", bucket_level);

endmodule
