// ============================================================================
// ow_share_online.sv : window firewall, BIST request stages and token bucket
// ============================================================================

module ow_share_online
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned BUCKET_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic offline,

    // Configuration and run control
    input window_t [WINDOWS-1:0] windows,
    input logic                  window_commit,
    input logic    [WINDOWS-1:0] window_changed,
    input logic    [WINDOWS-1:0] window_new,
    input logic    [SHARE_W-1:0] share,
    input logic                  run_active,
    input logic                  engine_idle,
    input logic    [WINDOWS-1:0] windows_busy,
    input logic                  soft_reset,
    input logic                  soft_reset_busy,
    input logic                  stray,

    // Address decode
    ow_fwdec_if.share fwdec,

    // Mission heads and their grants
    input  logic         [PORTS-1:0] ar_valid,
    input  mission_req_t [PORTS-1:0] ar_head,
    input  logic         [PORTS-1:0] aw_present,
    input  logic         [PORTS-1:0] aw_valid,
    input  mission_req_t [PORTS-1:0] aw_head,
    input  logic         [PORTS-1:0] ar_seq_room,
    input  logic         [PORTS-1:0] aw_seq_room,
    input  logic         [PORTS-1:0] r_local_room,
    input  logic         [PORTS-1:0] b_local_room,
    input  logic         [PORTS-1:0] r_local_waiting,
    input  logic         [PORTS-1:0] b_local_waiting,
    input  logic         [PORTS-1:0] r_untaken,
    input  logic         [PORTS-1:0] b_untaken,
    input  logic                     r_ctrl_untaken,
    input  logic                     b_ctrl_untaken,
    input  logic         [PORTS-1:0] w_withheld,
    input  logic                     worder_room,
    input  logic                     worder_withheld,
    input  logic                     ar_stage_room,
    input  logic                     aw_stage_room,
    output logic         [PORTS-1:0] ar_refuse,
    output logic         [PORTS-1:0] aw_refuse,
    input  logic         [PORTS-1:0] ar_forward_grant,
    input  logic         [PORTS-1:0] ar_local_grant,
    input  logic         [PORTS-1:0] aw_forward_grant,
    input  logic         [PORTS-1:0] aw_local_grant,

    // Forward counts and controller completions
    input logic [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] ar_outstanding,
    input logic [PORTS-1:0][ MISSION_IDS-1:0][OUTSTANDING_W-1:0] aw_outstanding,
    input logic [PORTS-1:0]                                      r_ctrl_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0]                    r_ctrl_done_id,
    input logic [PORTS-1:0]                                      b_ctrl_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0]                    b_ctrl_done_id,

    // BIST requests from issue into the stage
    input  logic      bist_ar_valid,
    output logic      bist_ar_ready,
    input  bist_req_t bist_ar,
    input  logic      bist_aw_valid,
    output logic      bist_aw_ready,
    input  bist_req_t bist_aw,
    input  logic      bist_w_valid,
    output logic      bist_w_ready,
    input  bist_w_t   bist_w,

    // Stage heads and their grants
    output logic        stage_ar_valid,
    output bist_req_t   stage_ar,
    output logic        stage_aw_valid,
    output bist_write_t stage_aw,
    input  logic        bist_ar_grant,
    input  logic        bist_aw_grant,
    input  logic        ar_bist_eligible,
    output logic        bist_ar_allowed,
    output logic        bist_aw_allowed,

    // BIST IDs and soft reset flush
    input  logic bist_ids_outstanding,
    input  logic bist_flush,
    output logic bist_outstanding,

    // Data beats at the controller
    input logic ddr_w_beat,
    input logic ddr_w_held,
    input logic ddr_r_beat,

    // Status
    output logic [          31:0] violation_count,
    output logic [AXI_ADDR_W-1:0] violation_addr,
    output logic                  violation_event,
    output logic                  outside_event,
    output logic                  drain_busy,
    output logic [   WINDOWS-1:0] held,

    // Checker view
    output window_t [ WINDOWS-1:0]                                                held_windows,
    output logic    [ WINDOWS-1:0]                                                draining,
    output logic    [         1:0][PORTS-1:0][MISSION_IDS-1:0][OUTSTANDING_W-1:0] drain_count,
    output logic    [ WINDOWS-1:0]                                                release_hold,
    output logic    [         1:0]                                                stage_allowed,
    output logic                                                                  refill_held,
    output logic    [BUCKET_W-1:0]                                                bucket_level
);

  // ==========================================================================
  // Window decode lanes
  // ==========================================================================
  localparam int unsigned MISSION_LANES = 4;
  localparam int unsigned BIST_LANES = 2;
  localparam int unsigned BIST_AR = 0;
  localparam int unsigned BIST_AW = 1;

  localparam int unsigned SLOTS = 2 * WINDOWS;

  logic [MISSION_LANES-1:0]            mission_closed;
  logic [   BIST_LANES-1:0][SLOTS-1:0] bist_hits;
  logic [        SLOTS-1:0]            allowed_mask;
  logic [        SLOTS-1:0]            stage_ar_hits;
  logic [        SLOTS-1:0]            stage_aw_hits;

  // Lanes 2p and 2p+1 carry the AR and AW heads of port p, lanes 4 and 5
  // the BIST requests at the stage input
  for (genvar p = 0; p < PORTS; p++) begin : g_lane
    assign fwdec.addr[2*p]   = ar_head[p].addr;
    assign fwdec.addr[2*p+1] = aw_head[p].addr;
  end

  assign fwdec.addr[MISSION_LANES+BIST_AR] = bist_ar.addr;
  assign fwdec.addr[MISSION_LANES+BIST_AW] = bist_aw.addr;

  // ==========================================================================
  // Windows, drain and hold
  // ==========================================================================
  // A request at the stage input or in the stage counts as presented, so a
  // hold is released by the idle BIST only with no BIST request anywhere
  // between the engine and the controller.
  assign bist_outstanding = bist_ids_outstanding || bist_ar_valid || bist_aw_valid
      || stage_ar_valid || stage_aw_valid;

  ow_share_win #(
      .MISSION_LANES(MISSION_LANES),
      .BIST_LANES   (BIST_LANES),
      .CHANNELS     (2)
  ) u_win (
      .clk            (clk),
      .rst_n          (rst_n),
      .windows        (windows),
      .commit         (window_commit),
      .changed        (window_changed),
      .added          (window_new),
      .lane_rank      (fwdec.rank),
      .lane_row       (fwdec.row),
      .mission_closed (mission_closed),
      .bist_hits      (bist_hits),
      .allowed_mask   (allowed_mask),
      .ar_outstanding (ar_outstanding),
      .aw_outstanding (aw_outstanding),
      .ar_forward     (ar_forward_grant),
      .ar_forward_id  ({ar_head[PORT_CPU].id, ar_head[PORT_TM].id}),
      .aw_forward     (aw_forward_grant),
      .aw_forward_id  ({aw_head[PORT_CPU].id, aw_head[PORT_TM].id}),
      .r_done         (r_ctrl_done),
      .r_done_id      (r_ctrl_done_id),
      .b_done         (b_ctrl_done),
      .b_done_id      (b_ctrl_done_id),
      .bist_busy      (bist_outstanding),
      .engine_idle    (engine_idle),
      .windows_busy   (windows_busy),
      .soft_reset     (soft_reset),
      .soft_reset_busy(soft_reset_busy),
      .drain_busy     (drain_busy),
      .held           (held),
      .held_windows   (held_windows),
      .draining       (draining),
      .drain_count    (drain_count),
      .release_hold   (release_hold)
  );

  // ==========================================================================
  // Firewall
  // ==========================================================================
  // Offline refuses every fragment. Online, a fragment is refused when its
  // head lies in a closed window in the cycle of its grant.
  for (genvar p = 0; p < PORTS; p++) begin : g_firewall
    assign ar_refuse[p] = offline || mission_closed[2*p];
    assign aw_refuse[p] = offline || mission_closed[2*p+1];
  end

  // Violations, AR before AW for the address
  logic                  ar_violation;
  logic                  aw_violation;
  logic [          31:0] violation_plus_one;
  logic [          31:0] violation_plus_two;
  logic [AXI_ADDR_W-1:0] ar_local_addr;
  logic [AXI_ADDR_W-1:0] aw_local_addr;

  assign ar_violation = !offline && (ar_local_grant != '0);
  assign aw_violation = !offline && (aw_local_grant != '0);
  assign ar_local_addr = ar_local_grant[PORT_CPU] ? ar_head[PORT_CPU].addr : ar_head[PORT_TM].addr;
  assign aw_local_addr = aw_local_grant[PORT_CPU] ? aw_head[PORT_CPU].addr : aw_head[PORT_TM].addr;

  assign violation_plus_one = (violation_count == '1) ? '1 : (violation_count + 32'd1);
  assign violation_plus_two = (violation_count >= 32'hFFFF_FFFE) ? '1 : (violation_count + 32'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      violation_count <= '0;
      violation_event <= 1'b0;
      violation_addr  <= '0;
    end else begin
      violation_event <= ar_violation || aw_violation;
      if (ar_violation && aw_violation) begin
        violation_count <= violation_plus_two;
      end else if (ar_violation || aw_violation) begin
        violation_count <= violation_plus_one;
      end
      if (ar_violation) begin
        violation_addr <= ar_local_addr;
      end else if (aw_violation) begin
        violation_addr <= aw_local_addr;
      end
    end
  end

  // ==========================================================================
  // Token bucket
  // ==========================================================================
  // A head holds back the idle refill unless an initiator keeps it out. A
  // write head without its beat still holds it back while the controller
  // holds a W beat, because the port's W registers carry beats of granted
  // fragments. A full controller stage counts as the initiators' hold when an
  // untaken response stops the controller's response channel, or when the W
  // beats due next are held back and the controller may wait for them.
  localparam int unsigned BUCKET_FRACTION_W = 8;

  logic             one_token;
  logic             two_tokens;
  logic             ar_stage_held;
  logic             aw_stage_held;
  logic             worder_was_withheld;
  logic             order_hold;
  logic [PORTS-1:0] r_own_hold;
  logic [PORTS-1:0] b_own_hold;
  logic [PORTS-1:0] ar_holds_refill;
  logic [PORTS-1:0] aw_holds_refill;

  assign ar_stage_held = ar_stage_room || !r_ctrl_untaken;
  assign aw_stage_held = aw_stage_room || (!b_ctrl_untaken && (ddr_w_held || !worder_withheld));

  // Held back W due next, for the ID limit and local responder terms. The
  // flop keeps the initiator's WVALID off a second path into the refill
  // select. Its lag costs the BIST the first idle token of a hold and gives
  // it one in the cycle the initiator resumes, in which the resumed beat has
  // not yet left the port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      worder_was_withheld <= 1'b0;
    end else begin
      worder_was_withheld <= worder_withheld;
    end
  end

  assign order_hold = worder_was_withheld && !ddr_w_held;

  for (genvar p = 0; p < PORTS; p++) begin : g_refill
    assign r_own_hold[p] = r_untaken[p] || r_ctrl_untaken;
    assign b_own_hold[p] = b_untaken[p] || b_ctrl_untaken || w_withheld[p] || order_hold;

    assign ar_holds_refill[p] = ar_valid[p]
        && (ar_refuse[p] || ar_stage_held)
        && (ar_seq_room[p] || !r_own_hold[p])
        && (!ar_refuse[p] || r_local_room[p] || (r_local_waiting[p] && !r_own_hold[p]));
    assign aw_holds_refill[p] = aw_present[p]
        && (aw_valid[p] || (ddr_w_held && !w_withheld[p]))
        && (aw_refuse[p] || worder_room || ddr_w_held)
        && (aw_refuse[p] || aw_stage_held)
        && (aw_seq_room[p] || !b_own_hold[p])
        && (!aw_refuse[p] || b_local_room[p] || (b_local_waiting[p] && !b_own_hold[p]));
  end

  assign refill_held = (ar_holds_refill != '0) || (aw_holds_refill != '0);

  ow_share_bucket #(
      .LEVEL_W   (BUCKET_W),
      .FRACTION_W(BUCKET_FRACTION_W)
  ) u_bucket (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (soft_reset),
      .share      (share),
      .w_beat     (ddr_w_beat),
      .r_beat     (ddr_r_beat),
      .refill_held(refill_held),
      .ar_spend   (bist_ar_grant && !offline),
      .aw_spend   (bist_aw_grant && !offline),
      .one_token  (one_token),
      .two_tokens (two_tokens),
      .level      (bucket_level)
  );

  // ==========================================================================
  // BIST request stage
  // ==========================================================================
  // Issue hands each request to a two-slot stage per channel, with its slot
  // hits from the lane of the stage input. The AW and W of a BIST write are
  // taken together, so a soft reset that empties the stage leaves no W beat
  // behind.
  //
  // The stage takes nothing until the soft reset has retired the old IDs,
  // because issue may hand out those IDs again. Offline it takes requests
  // only while the BIST owns the channel, and grants what it holds.
  logic              stage_open;
  logic              ar_push;
  logic              aw_push;
  logic              ar_stage_ready;
  logic              aw_stage_ready;
  logic              write_valid;
  logic        [1:0] write_ready;
  bist_write_t       write_in;

  assign stage_open    = !soft_reset_busy && (!offline || run_active);
  assign ar_push       = bist_ar_valid && stage_open;
  assign bist_ar_ready = ar_stage_ready && stage_open;
  assign write_in      = '{req: bist_aw, w: bist_w};

  ow_join #(
      .INPUTS(2)
  ) u_bist_write (
      .in_valid ({bist_w_valid, bist_aw_valid}),
      .in_ready (write_ready),
      .out_valid(write_valid),
      .out_ready(aw_stage_ready && stage_open)
  );

  assign aw_push       = write_valid && stage_open;
  assign bist_aw_ready = write_ready[0];
  assign bist_w_ready  = write_ready[1];

  ow_share_stage #(
      .WIDTH($bits(bist_req_t)),
      .SLOTS(SLOTS)
  ) u_ar_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (ar_push),
      .in_ready (ar_stage_ready),
      .in_data  (bist_ar),
      .in_hits  (bist_hits[BIST_AR]),
      .commit   (window_commit),
      .changed  (window_changed),
      .added    (window_new),
      .out_valid(stage_ar_valid),
      .out_ready(bist_ar_grant),
      .out_data (stage_ar),
      .out_hits (stage_ar_hits)
  );

  ow_share_stage #(
      .WIDTH($bits(bist_write_t)),
      .SLOTS(SLOTS)
  ) u_aw_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (soft_reset),
      .in_valid (aw_push),
      .in_ready (aw_stage_ready),
      .in_data  (write_in),
      .in_hits  (bist_hits[BIST_AW]),
      .commit   (window_commit),
      .changed  (window_changed),
      .added    (window_new),
      .out_valid(stage_aw_valid),
      .out_ready(bist_aw_grant),
      .out_data (stage_aw),
      .out_hits (stage_aw_hits)
  );

  // ==========================================================================
  // BIST window check
  // ==========================================================================
  // A stage head is decided in every cycle from its stored hits and the
  // allowed mask of the cycle, so one channel can be granted on consecutive
  // cycles. With less than two tokens an eligible BIST read keeps the BIST
  // write out of AW arbitration, so a waiting mission fragment takes that AW
  // grant.
  logic bist_base;
  logic bist_stopped;
  logic ar_outside;
  logic aw_outside;

  assign bist_base = rst_n && !bist_flush && !bist_stopped;
  assign stage_allowed[BIST_AR] = (stage_ar_hits & allowed_mask) != '0;
  assign stage_allowed[BIST_AW] = (stage_aw_hits & allowed_mask) != '0;

  assign bist_ar_allowed = offline ? bist_base : (bist_base && stage_allowed[BIST_AR] && one_token);
  assign bist_aw_allowed = offline ? bist_base
      : (bist_base && stage_allowed[BIST_AW] && one_token && (two_tokens || !ar_bist_eligible));

  assign ar_outside = !offline && bist_base && stage_ar_valid && !stage_allowed[BIST_AR];
  assign aw_outside = !offline && bist_base && stage_aw_valid && !stage_allowed[BIST_AW];

  // The BIST stays stopped until a reset clears the engine, so one request
  // outside raises one event. The stage keeps the refused head. A stray
  // response stops it too, because requests still in the stage belong to the
  // failed run and must not reach the controller after the fatal error.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_stopped  <= 1'b0;
      outside_event <= 1'b0;
    end else begin
      bist_stopped  <= !soft_reset && (bist_stopped || ar_outside || aw_outside || stray);
      outside_event <= ar_outside || aw_outside;
    end
  end

endmodule
