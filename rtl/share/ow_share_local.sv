// ============================================================================
// ow_share_local.sv : local error responder and port response merge
// ============================================================================

module ow_share_local
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter bit          READ   = 1'b1,
    parameter int unsigned DATA_W = AXI_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // Refused fragment taken in
    input  logic                     accept_valid,
    input  logic [ MISSION_ID_W-1:0] accept_id,
    input  logic [OUTSTANDING_W-1:0] accept_seq,
    input  logic [              7:0] accept_len,
    input  logic [              1:0] accept_resp,
    input  logic                     accept_last,
    output logic                     room,
    output logic                     waiting,
    output logic [ LOCAL_SLOT_W-1:0] free_slot,

    // Write data of a slot drained at the port
    input logic                    w_done,
    input logic [LOCAL_SLOT_W-1:0] w_done_slot,

    // Completion counts of this port and channel
    input logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] complete_seq,
    input logic [MISSION_IDS-1:0]                    complete_last,

    // Controller responses routed to this port
    input  logic                    ctrl_valid,
    output logic                    ctrl_ready,
    input  logic [MISSION_ID_W-1:0] ctrl_id,
    input  logic [             1:0] ctrl_resp,
    input  logic                    ctrl_last,
    input  logic [      DATA_W-1:0] ctrl_data,

    // Merged responses to the port
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic [MISSION_ID_W-1:0] out_id,
    output logic [             1:0] out_resp,
    output logic                    out_last,
    output logic [      DATA_W-1:0] out_data,

    // Fragment completions
    output logic                    ctrl_done,
    output logic [MISSION_ID_W-1:0] ctrl_done_id,
    output logic                    local_done,
    output logic [MISSION_ID_W-1:0] local_done_id
);

  localparam int unsigned SLOTS = LOCAL_RESP_DEPTH;

  // ==========================================================================
  // Slots
  // ==========================================================================
  logic [SLOTS-1:0]                    slot_valid;
  logic [SLOTS-1:0]                    slot_w_done;
  logic [SLOTS-1:0][ MISSION_ID_W-1:0] slot_id;
  logic [SLOTS-1:0][OUTSTANDING_W-1:0] slot_seq;
  logic [SLOTS-1:0][              7:0] slot_len;
  logic [SLOTS-1:0][              1:0] slot_resp;
  logic [SLOTS-1:0]                    slot_last;

  // Next answer of its ID
  logic [SLOTS-1:0]                    slot_due;
  logic [SLOTS-1:0]                    slot_ready;
  logic [SLOTS-1:0]                    slot_holds_ctrl;

  for (genvar s = 0; s < SLOTS; s++) begin : g_due
    assign slot_due[s]        = slot_valid[s] && (slot_seq[s] == complete_seq[slot_id[s]]);
    assign slot_ready[s]      = slot_due[s] && (READ || slot_w_done[s]);
    assign slot_holds_ctrl[s] = slot_due[s] && (slot_id[s] == ctrl_id);
  end

  always_comb begin
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid[s]) begin
        free_slot = LOCAL_SLOT_W'(s);
      end
    end
  end

  assign room = !(&slot_valid);

  // ==========================================================================
  // Local fragment in progress
  // ==========================================================================
  logic                    active;
  logic [LOCAL_SLOT_W-1:0] active_slot;
  logic [             7:0] beat;
  logic                    local_last;
  logic                    local_take;
  logic                    finishing;
  logic [       SLOTS-1:0] pick_mask;
  logic                    pick_valid;
  logic [LOCAL_SLOT_W-1:0] pick_slot;

  assign local_last = READ ? (beat == slot_len[active_slot]) : 1'b1;
  assign finishing  = local_take && local_last;

  // Full and every slot waiting for earlier responses or its W beats
  assign waiting    = !room && !active;

  always_comb begin
    pick_mask = slot_ready;
    if (active) begin
      pick_mask[active_slot] = 1'b0;
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (pick_mask[s]) begin
        pick_valid = 1'b1;
        pick_slot  = LOCAL_SLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      active_slot <= '0;
      beat        <= '0;
    end else if (!active || finishing) begin
      active      <= pick_valid;
      active_slot <= pick_slot;
      beat        <= '0;
    end else if (local_take) begin
      beat <= beat + 1'b1;
    end
  end

  // Slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid  <= '0;
      slot_w_done <= '0;
    end else begin
      if (finishing) begin
        slot_valid[active_slot] <= 1'b0;
      end
      if (accept_valid) begin
        slot_valid[free_slot]  <= 1'b1;
        slot_w_done[free_slot] <= 1'b0;
      end
      if (w_done) begin
        slot_w_done[w_done_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      slot_id[free_slot]   <= accept_id;
      slot_seq[free_slot]  <= accept_seq;
      slot_len[free_slot]  <= READ ? accept_len : 8'd0;
      slot_resp[free_slot] <= accept_resp;
      slot_last[free_slot] <= accept_last;
    end
  end

  // ==========================================================================
  // Fragment position
  // ==========================================================================
  // A write fragment that is not the last of its burst sends no B. Its
  // response is folded into the worst response of its ID and taken at once,
  // without the output stage.
  logic ctrl_held;
  logic ctrl_eligible;
  logic ctrl_burst_last;
  logic local_burst_last;
  logic ctrl_fold;
  logic local_fold;
  logic ctrl_offer;
  logic local_offer;

  assign ctrl_held        = |slot_holds_ctrl;
  assign ctrl_eligible    = ctrl_valid && !ctrl_held;
  assign ctrl_burst_last  = complete_last[ctrl_id];
  assign local_burst_last = slot_last[active_slot];

  assign ctrl_fold        = !READ && ctrl_eligible && !ctrl_burst_last;
  assign local_fold       = !READ && active && !local_burst_last;
  assign ctrl_offer       = ctrl_eligible && (READ || ctrl_burst_last);
  assign local_offer      = active && (READ || local_burst_last);

  // ==========================================================================
  // Merge
  // ==========================================================================
  // A controller response waits while a local answer of the same ID is due,
  // so responses of one ID leave in request order. Local beats of other IDs
  // may pass between controller beats.
  logic       choose_local;
  logic       prefer_local;
  logic       stalled;
  logic       stalled_local;
  logic [1:0] source_resp;
  logic [1:0] worst_resp;

  // A stalled beat keeps its source, so the output stays persistent when
  // the other source turns up meanwhile.
  always_comb begin
    if (stalled) begin
      choose_local = stalled_local;
    end else if (local_offer && ctrl_offer) begin
      choose_local = prefer_local;
    end else begin
      choose_local = local_offer;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled       <= 1'b0;
      stalled_local <= 1'b0;
    end else begin
      stalled       <= out_valid && !out_ready;
      stalled_local <= choose_local;
    end
  end

  assign source_resp = choose_local ? slot_resp[active_slot] : ctrl_resp;

  assign out_valid   = local_offer || ctrl_offer;
  assign out_id      = choose_local ? slot_id[active_slot] : ctrl_id;
  assign out_resp    = READ ? source_resp : ((source_resp > worst_resp) ? source_resp : worst_resp);
  assign out_data    = choose_local ? '0 : ctrl_data;

  if (READ) begin : g_read_last
    assign out_last = choose_local ? (local_last && local_burst_last)
                    : (ctrl_last && ctrl_burst_last);
  end else begin : g_write_last
    assign out_last = 1'b1;
  end

  assign local_take = (out_ready && choose_local && local_offer) || local_fold;
  assign ctrl_ready = (out_ready && !choose_local && !ctrl_held) || ctrl_fold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_local <= 1'b0;
    end else if (out_valid && out_ready) begin
      prefer_local <= !choose_local;
    end
  end

  // ==========================================================================
  // Worst write response per ID
  // ==========================================================================
  // Codes rank by value (DECERR, SLVERR, EXOKAY, OKAY). The burst's B takes
  // the worst of its fragments and clears the register of its ID.
  logic [MISSION_IDS-1:0][1:0] worst;

  if (READ) begin : g_no_worst
    assign worst = '0;
  end else begin : g_worst
    for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
      logic send_hit;
      logic ctrl_hit;
      logic local_hit;

      assign send_hit  = out_valid && out_ready && (out_id == MISSION_ID_W'(id));
      assign ctrl_hit  = ctrl_fold && (ctrl_id == MISSION_ID_W'(id));
      assign local_hit = local_fold && (slot_id[active_slot] == MISSION_ID_W'(id));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          worst[id] <= RESP_OKAY;
        end else if (send_hit) begin
          worst[id] <= RESP_OKAY;
        end else if (ctrl_hit && (ctrl_resp > worst[id])) begin
          worst[id] <= ctrl_resp;
        end else if (local_hit && (slot_resp[active_slot] > worst[id])) begin
          worst[id] <= slot_resp[active_slot];
        end
      end
    end
  end

  assign worst_resp    = worst[out_id];

  // ==========================================================================
  // Completions
  // ==========================================================================
  assign ctrl_done     = ctrl_valid && ctrl_ready && ctrl_last;
  assign ctrl_done_id  = ctrl_id;
  assign local_done    = finishing;
  assign local_done_id = slot_id[active_slot];

endmodule
