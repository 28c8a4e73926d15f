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

    // Refused request taken in
    input  logic                     accept_valid,
    input  logic [ MISSION_ID_W-1:0] accept_id,
    input  logic [OUTSTANDING_W-1:0] accept_seq,
    input  logic [              7:0] accept_len,
    input  logic [              1:0] accept_resp,
    output logic                     room,
    output logic [ LOCAL_SLOT_W-1:0] free_slot,

    // Write data of a slot drained at the port
    input logic                    w_done,
    input logic [LOCAL_SLOT_W-1:0] w_done_slot,

    // Completion counts of this port and channel
    input logic [MISSION_IDS-1:0][OUTSTANDING_W-1:0] complete_seq,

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

    // Completions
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
  // Local burst in progress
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
    end
  end

  // ==========================================================================
  // Merge
  // ==========================================================================
  // A controller response waits while a local answer of the same ID is due,
  // so responses of one ID leave in request order. Local beats of other IDs
  // may pass between controller beats.
  logic ctrl_held;
  logic ctrl_eligible;
  logic choose_local;
  logic prefer_local;
  logic stalled;
  logic stalled_local;

  assign ctrl_held     = |slot_holds_ctrl;
  assign ctrl_eligible = ctrl_valid && !ctrl_held;

  // A stalled beat keeps its source, so the output stays persistent when
  // the other source turns up meanwhile.
  always_comb begin
    if (stalled) begin
      choose_local = stalled_local;
    end else if (active && ctrl_eligible) begin
      choose_local = prefer_local;
    end else begin
      choose_local = active;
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

  assign out_valid  = active || ctrl_eligible;
  assign out_id     = choose_local ? slot_id[active_slot] : ctrl_id;
  assign out_resp   = choose_local ? slot_resp[active_slot] : ctrl_resp;
  assign out_last   = choose_local ? local_last : ctrl_last;
  assign out_data   = choose_local ? '0 : ctrl_data;

  assign local_take = out_ready && choose_local && active;
  assign ctrl_ready = out_ready && !choose_local && !ctrl_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_local <= 1'b0;
    end else if (out_valid && out_ready) begin
      prefer_local <= !choose_local;
    end
  end

  // ==========================================================================
  // Completions
  // ==========================================================================
  assign ctrl_done     = ctrl_valid && ctrl_ready && ctrl_last;
  assign ctrl_done_id  = ctrl_id;
  assign local_done    = finishing;
  assign local_done_id = slot_id[active_slot];

endmodule
