// ============================================================================
// route_merge.sv : per-ID response order at one port merge
// ============================================================================

module formal_route_merge
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter bit          READ     = 1'b1,
    parameter int unsigned PART     = 2,
    parameter int unsigned IDS_USED = MISSION_IDS
) (
    input logic clk,
    input logic rst_n,

    // Fragment grant of the port's head
    input logic                    grant,
    input logic                    grant_local,
    input logic [MISSION_ID_W-1:0] grant_id,
    input logic [             7:0] grant_len,
    input logic                    grant_last,

    // Write data of a local slot drained at the port
    input logic                    w_done,
    input logic [LOCAL_SLOT_W-1:0] w_done_slot,

    // Controller response at the head of its stage
    input logic                    ctrl_in_valid,
    input logic [MISSION_ID_W-1:0] ctrl_id,
    input logic [             1:0] ctrl_resp,
    input logic                    ctrl_last,

    input logic out_ready,

    // Watched ID, the burst marked on it and a sequence count probed
    input logic [ MISSION_ID_W-1:0] watch_id,
    input logic                     mark,
    input logic [OUTSTANDING_W-1:0] probe_seq
);

  localparam int unsigned OPEN_W = OUTSTANDING_W + 1;
  localparam int unsigned SLOTS = LOCAL_RESP_DEPTH;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  // ==========================================================================
  // Tracker and merge
  // ==========================================================================
  logic                                       ctrl_valid;
  logic                                       ctrl_ready;
  logic                                       ctrl_done;
  logic [MISSION_ID_W-1:0]                    ctrl_done_id;
  logic                                       local_done;
  logic [MISSION_ID_W-1:0]                    local_done_id;
  logic [ MISSION_IDS-1:0]                    room;
  logic [ MISSION_IDS-1:0]                    forwarded;
  logic [ MISSION_IDS-1:0][OUTSTANDING_W-1:0] issue_seq;
  logic [ MISSION_IDS-1:0][OUTSTANDING_W-1:0] complete_seq;
  logic [ MISSION_IDS-1:0]                    complete_last;
  logic [ MISSION_IDS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic                                       idle;
  logic                                       local_room;
  logic [LOCAL_SLOT_W-1:0]                    free_slot;
  logic                                       out_valid;
  logic [MISSION_ID_W-1:0]                    out_id;
  logic [             1:0]                    out_resp;
  logic                                       out_last;
  logic                                       out_data;

  ow_share_track u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_valid  (grant),
      .issue_id     (grant_id),
      .issue_forward(!grant_local),
      .issue_last   (grant_last),
      .ctrl_done    (ctrl_done),
      .ctrl_done_id (ctrl_done_id),
      .local_done   (local_done),
      .local_done_id(local_done_id),
      .room         (room),
      .forwarded    (forwarded),
      .issue_seq    (issue_seq),
      .complete_seq (complete_seq),
      .complete_last(complete_last),
      .outstanding  (outstanding),
      .idle         (idle)
  );

  ow_share_local #(
      .READ  (READ),
      .DATA_W(1)
  ) u_local (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept_valid (grant && grant_local),
      .accept_id    (grant_id),
      .accept_seq   (issue_seq[grant_id]),
      .accept_len   (READ ? grant_len : 8'd0),
      .accept_resp  (RESP_SLVERR),
      .accept_last  (grant_last),
      .room         (local_room),
      .free_slot    (free_slot),
      .w_done       (w_done),
      .w_done_slot  (w_done_slot),
      .complete_seq (complete_seq),
      .complete_last(complete_last),
      .ctrl_valid   (ctrl_valid),
      .ctrl_ready   (ctrl_ready),
      .ctrl_id      (ctrl_id),
      .ctrl_resp    (ctrl_resp),
      .ctrl_last    (READ ? ctrl_last : 1'b1),
      .ctrl_data    (1'b0),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_id       (out_id),
      .out_resp     (out_resp),
      .out_last     (out_last),
      .out_data     (out_data),
      .ctrl_done    (ctrl_done),
      .ctrl_done_id (ctrl_done_id),
      .local_done   (local_done),
      .local_done_id(local_done_id)
  );

  // The router passes a controller response to the port only for an ID with
  // a forwarded fragment, as in ow_share_route
  assign ctrl_valid = ctrl_in_valid && forwarded[ctrl_id];

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                     started = 1'b0;
  logic                     ctrl_hold;
  logic [ MISSION_ID_W-1:0] ctrl_id_q;
  logic [              1:0] ctrl_resp_q;
  logic                     ctrl_last_q;
  logic [ MISSION_ID_W-1:0] watch_id_q;
  logic [OUTSTANDING_W-1:0] probe_seq_q;
  logic                     in_burst;
  logic [ MISSION_ID_W-1:0] burst_id;
  logic [        SLOTS-1:0] w_waiting;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    ctrl_hold   <= rst_n && ctrl_valid && !ctrl_ready;
    ctrl_id_q   <= ctrl_id;
    ctrl_resp_q <= ctrl_resp;
    ctrl_last_q <= ctrl_last;
    watch_id_q  <= watch_id;
    probe_seq_q <= probe_seq;
  end

  // Head burst whose fragments are being granted, and local write slots
  // whose data has not yet drained
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst  <= 1'b0;
      burst_id  <= '0;
      w_waiting <= '0;
    end else begin
      if (grant) begin
        in_burst <= !grant_last;
        burst_id <= grant_id;
      end
      if (w_done) begin
        w_waiting[w_done_slot] <= 1'b0;
      end
      if (!READ && grant && grant_local) begin
        w_waiting[free_slot] <= 1'b1;
      end
    end
  end

  // The head keeps its burst until the last fragment is granted, and a
  // fragment has at most FRAGMENT_BEATS beats. The arbiter grants only with
  // per-ID room and, for a local answer, a free slot. The response stage
  // holds its head until taken. A local write's data drains once.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_id == watch_id_q);
      assume (probe_seq == probe_seq_q);
    end
    assume (32'(watch_id) < IDS_USED);
    assume (32'(grant_id) < IDS_USED);
    assume (32'(ctrl_id) < IDS_USED);
    assume (grant_len < 8'(FRAGMENT_BEATS));
    if (grant) begin
      assume (room[grant_id]);
      assume (!grant_local || local_room);
      assume (!in_burst || (grant_id == burst_id));
    end
    if (ctrl_hold) begin
      assume (ctrl_in_valid && (ctrl_id == ctrl_id_q) && (ctrl_resp == ctrl_resp_q)
          && (ctrl_last == ctrl_last_q));
    end
    if (w_done) begin
      assume (!READ && w_waiting[w_done_slot]);
    end
  end

  // ==========================================================================
  // Open fragments of the watched ID
  // ==========================================================================
  // A fragment is open from its grant until the merge completes it.
  logic              watch_grant;
  logic              watch_first;
  logic              watch_ctrl_done;
  logic              watch_complete;
  logic              watch_out;
  logic [OPEN_W-1:0] fragment_open;
  logic [OPEN_W-1:0] forward_open;

  assign watch_grant     = grant && (grant_id == watch_id);
  assign watch_first     = watch_grant && !in_burst;
  assign watch_ctrl_done = ctrl_done && (ctrl_done_id == watch_id);
  assign watch_complete  = watch_ctrl_done || (local_done && (local_done_id == watch_id));
  assign watch_out       = out_valid && (out_id == watch_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fragment_open <= '0;
      forward_open  <= '0;
    end else begin
      fragment_open <= fragment_open + OPEN_W'(watch_grant) - OPEN_W'(watch_complete);
      forward_open  <= forward_open + OPEN_W'(watch_grant && !grant_local)
          - OPEN_W'(watch_ctrl_done);
    end
  end

  // ==========================================================================
  // Marked burst
  // ==========================================================================
  // The fragments ahead of the marked burst are counted at its first grant.
  // Its own fragments are counted while they are granted and until the merge
  // completes them. Once every fragment ahead has completed, a response of
  // the watched ID belongs to the marked burst.
  logic                     marked;
  logic                     mark_granting;
  logic                     mark_any_local;
  logic                     mark_any_forward;
  logic                     out_answered;
  logic [       OPEN_W-1:0] fragment_before;
  logic [       OPEN_W-1:0] ctrl_before;
  logic [OUTSTANDING_W-1:0] mark_done;
  logic [       OPEN_W-1:0] mark_left;
  logic [       OPEN_W-1:0] mark_forward_left;
  logic [OUTSTANDING_W-1:0] mark_start;
  logic                     mark_done_local;
  logic                     mark_done_forward;
  logic                     mark_grant;
  logic                     mark_ctrl_done;
  logic                     mark_complete;
  logic                     mark_finish;
  logic                     ctrl_tag;

  assign mark_grant = (!marked && mark && watch_first) || (marked && mark_granting && grant);
  assign mark_ctrl_done = marked && watch_ctrl_done && (ctrl_before == '0)
      && (mark_forward_left != '0);
  assign mark_complete = marked && watch_complete && (fragment_before == '0) && (mark_left != '0);
  assign mark_finish = mark_complete && !mark_granting && (mark_left == OPEN_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked            <= 1'b0;
      mark_granting     <= 1'b0;
      mark_any_local    <= 1'b0;
      mark_any_forward  <= 1'b0;
      out_answered      <= 1'b0;
      fragment_before   <= '0;
      ctrl_before       <= '0;
      mark_done         <= '0;
      mark_left         <= '0;
      mark_forward_left <= '0;
      mark_start        <= '0;
      mark_done_local   <= 1'b0;
      mark_done_forward <= 1'b0;
    end else begin
      if (!marked && mark && watch_first) begin
        marked          <= 1'b1;
        fragment_before <= fragment_open - OPEN_W'(watch_complete);
        ctrl_before     <= forward_open - OPEN_W'(watch_ctrl_done);
        mark_start      <= issue_seq[watch_id];
      end
      if (mark_complete) begin
        if (watch_ctrl_done) begin
          mark_done_forward <= 1'b1;
        end else begin
          mark_done_local <= 1'b1;
        end
      end
      if (mark_grant) begin
        mark_granting <= !grant_last;
        if (grant_local) begin
          mark_any_local <= 1'b1;
        end else begin
          mark_any_forward <= 1'b1;
        end
      end
      mark_done <= mark_done + OUTSTANDING_W'(mark_complete);
      mark_left <= mark_left + OPEN_W'(mark_grant) - OPEN_W'(mark_complete);
      mark_forward_left <= mark_forward_left + OPEN_W'(mark_grant && !grant_local)
          - OPEN_W'(mark_ctrl_done);
      if (marked && watch_complete && (fragment_before != '0)) begin
        fragment_before <= fragment_before - 1'b1;
      end
      if (marked && watch_ctrl_done && (ctrl_before != '0)) begin
        ctrl_before <= ctrl_before - 1'b1;
      end
      if (mark_finish) begin
        out_answered <= 1'b1;
      end
    end
  end

  // The controller tags the fragments of the marked burst and no other
  // fragment of the watched ID
  assign ctrl_tag = marked && (ctrl_before == '0) && (mark_forward_left != '0);

  always_comb begin
    if (rst_n && ctrl_in_valid && (ctrl_id == watch_id)) begin
      assume (ctrl_resp == (ctrl_tag ? RESP_EXOKAY : RESP_OKAY));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A read beat of the marked burst carries the code of its fragment's kind.
  // The write response is the worst code of the burst's fragments.
  logic mark_out;
  logic kind_ok;

  assign mark_out = marked && !out_answered && watch_out && (fragment_before == '0);

  if (READ) begin : g_read_kind
    assign kind_ok = ((out_resp == RESP_EXOKAY) && mark_any_forward)
        || ((out_resp == RESP_SLVERR) && mark_any_local);
  end else begin : g_write_kind
    assign kind_ok = !mark_granting && (out_resp == (mark_any_local ? RESP_SLVERR : RESP_EXOKAY));
  end

  if (PART >= 2) begin : g_properties
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_owned : assert (!watch_out || (fragment_open != '0));
        a_in_place : assert (!mark_out || kind_ok);
        a_whole : assert ((mark_out && out_ready && out_last) == mark_finish);
        a_nothing_overtakes :
        assert (!(marked && watch_out && (fragment_before != '0)) || (out_resp != RESP_EXOKAY));
      end
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // These tie the counts above to the state of the tracker and the merge, so
  // that the properties are inductive. Offsets are taken from the watched
  // ID's completion count, its oldest open fragment. They are proved in three
  // parts, each assuming what the parts before it proved, to keep every
  // induction step small: PART 0 the state of the units, PART 1 the
  // last-fragment bits inside the marked burst at one probed sequence count,
  // PART 2 the rest and the properties. PART 3 checks the properties alone
  // for a bounded run and leaves this section out, so it depends on the ports
  // of the two units only.
  if (PART != 3) begin : g_invariants
    localparam int unsigned SEQ_SLOTS = 1 << OUTSTANDING_W;

    logic [MISSION_IDS-1:0][SEQ_SLOTS-1:0] id_last_bits;

    for (genvar id = 0; id < MISSION_IDS; id++) begin : g_last_bits
      assign id_last_bits[id] = u_track.g_id[id].last_bits;
    end

    logic [    SEQ_SLOTS-1:0]                    last_bits;
    logic [OUTSTANDING_W-1:0]                    issued;
    logic [OUTSTANDING_W-1:0]                    completed;
    logic [OUTSTANDING_W-1:0]                    pending;
    logic                                        watch_in_burst;
    logic [       OPEN_W-1:0]                    mark_end;
    logic [OUTSTANDING_W-1:0]                    mark_last_seq;
    logic [        SLOTS-1:0]                    watch_slot;
    logic [        SLOTS-1:0][OUTSTANDING_W-1:0] slot_offset;
    logic [       OPEN_W-1:0]                    slots_open;
    logic [       OPEN_W-1:0]                    slots_before;
    logic [       OPEN_W-1:0]                    slots_mark;
    logic [              1:0]                    mark_worst;

    assign last_bits      = id_last_bits[watch_id];
    assign issued         = issue_seq[watch_id];
    assign completed      = complete_seq[watch_id];
    assign pending        = issued - completed;
    assign watch_in_burst = in_burst && (burst_id == watch_id);
    assign mark_end       = fragment_before + mark_left;
    assign mark_last_seq  = completed + OUTSTANDING_W'(mark_end) - 1'b1;

    always_comb begin
      slots_open   = '0;
      slots_before = '0;
      slots_mark   = '0;
      for (int s = 0; s < SLOTS; s++) begin
        watch_slot[s] = u_local.slot_valid[s] && (u_local.slot_id[s] == watch_id);
        slot_offset[s] = u_local.slot_seq[s] - completed;
        slots_open = slots_open + OPEN_W'(watch_slot[s]);
        slots_before   = slots_before + OPEN_W'(watch_slot[s]
            && (OPEN_W'(slot_offset[s]) < fragment_before));
        slots_mark     = slots_mark + OPEN_W'(watch_slot[s]
            && (OPEN_W'(slot_offset[s]) >= fragment_before)
            && (OPEN_W'(slot_offset[s]) < mark_end));
      end
    end

    always_comb begin
      if (mark_done_local) begin
        mark_worst = RESP_SLVERR;
      end else if (mark_done_forward) begin
        mark_worst = RESP_EXOKAY;
      end else begin
        mark_worst = RESP_OKAY;
      end
    end

    // State lemmas
    logic                              lemma_open;
    logic                              lemma_forward;
    logic                              lemma_split;
    logic                              lemma_newest;
    logic                              lemma_active;
    logic                              lemma_stalled_local;
    logic                              lemma_stalled_ctrl;
    logic                              lemma_hold;
    logic [MISSION_IDS-1:0]            lemma_id_split;
    logic [      SLOTS-1:0]            lemma_slot;
    logic [      SLOTS-1:0][SLOTS-1:0] lemma_distinct;
    logic                              lemmas;

    assign lemma_open = fragment_open == OPEN_W'(pending);
    assign lemma_forward = forward_open == OPEN_W'(outstanding[watch_id]);
    assign lemma_split = forward_open + slots_open == fragment_open;
    assign lemma_newest = (pending == '0) || watch_in_burst || last_bits[issued-1'b1];
    assign lemma_active = !u_local.active || (u_local.slot_valid[u_local.active_slot]
        && (READ || u_local.slot_w_done[u_local.active_slot])
        && (u_local.slot_seq[u_local.active_slot]
        == complete_seq[u_local.slot_id[u_local.active_slot]]));
    assign lemma_stalled_local = !(u_local.stalled && u_local.stalled_local) || u_local.local_offer;
    assign lemma_stalled_ctrl = !(u_local.stalled && !u_local.stalled_local)
        || (ctrl_hold && u_local.ctrl_offer);
    assign lemma_hold = !ctrl_hold || forwarded[ctrl_id_q];

    // Every ID, not only the watched one, splits its open fragments between
    // the controller and the local slots, because a response of any ID held at
    // the merge must stay offered.
    for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
      logic [OPEN_W-1:0] id_slots;

      always_comb begin
        id_slots = '0;
        for (int s = 0; s < SLOTS; s++) begin
          id_slots = id_slots
              + OPEN_W'(u_local.slot_valid[s] && (u_local.slot_id[s] == MISSION_ID_W'(id)));
        end
      end

      assign lemma_id_split[id] = OPEN_W'(outstanding[id]) + id_slots
          == OPEN_W'(OUTSTANDING_W'(issue_seq[id] - complete_seq[id]));
    end

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      logic [MISSION_ID_W-1:0] id;

      assign id = u_local.slot_id[s];
      assign lemma_slot[s] = (READ
          || (w_waiting[s] == (u_local.slot_valid[s] && !u_local.slot_w_done[s])))
          && (!u_local.slot_valid[s] || ((u_local.slot_resp[s] == RESP_SLVERR)
          && (OUTSTANDING_W'(u_local.slot_seq[s] - complete_seq[id])
          < OUTSTANDING_W'(issue_seq[id] - complete_seq[id]))
          && (!watch_slot[s] || (u_local.slot_last[s] == last_bits[u_local.slot_seq[s]]))));

      for (genvar t = 0; t < SLOTS; t++) begin : g_pair
        assign lemma_distinct[s][t] = (t <= s) || !(u_local.slot_valid[s] && u_local.slot_valid[t]
            && (u_local.slot_id[s] == u_local.slot_id[t]))
            || (u_local.slot_seq[s] != u_local.slot_seq[t]);
      end
    end

    assign lemmas = lemma_open && lemma_forward && lemma_split && lemma_newest && lemma_active
        && lemma_stalled_local && lemma_stalled_ctrl && lemma_hold && (&lemma_id_split)
        && (&lemma_slot) && (&lemma_distinct);

    if ((PART == 1) || (PART == 2)) begin : g_lemmas_assumed
      always_comb begin
        if (started && rst_n) begin
          assume (lemmas);
        end
      end
    end else if (PART == 0) begin : g_lemmas
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          i_open : assert (lemma_open);
          i_forward : assert (lemma_forward);
          i_split : assert (lemma_split);
          i_newest : assert (lemma_newest);
          i_active : assert (lemma_active);
          i_stalled_local : assert (lemma_stalled_local);
          i_stalled_ctrl : assert (lemma_stalled_ctrl);
          i_hold : assert (lemma_hold);
          i_id_split : assert (&lemma_id_split);
          i_slot : assert (&lemma_slot);
          i_distinct : assert (&lemma_distinct);
        end
      end
    end

    // Order invariants
    logic                 mark_counts;
    logic [SEQ_SLOTS-1:0] mark_inside;

    assign mark_counts = (marked || (!mark_granting && !mark_any_local && !mark_any_forward
        && !out_answered && (mark_left == '0) && (mark_forward_left == '0) && (mark_done == '0)
        && !mark_done_local && !mark_done_forward))
        && (!(marked && !out_answered)
        || ((fragment_before <= fragment_open) && (mark_left <= fragment_open)
        && (mark_end <= fragment_open)
        && ((fragment_before == '0)
        || ((mark_done == '0) && !mark_done_local && !mark_done_forward))
        && (completed + OUTSTANDING_W'(fragment_before) - mark_done == mark_start)
        && (mark_granting || (mark_left != '0))
        && (!mark_granting || (watch_in_burst && (mark_end == fragment_open)))))
        && (!(marked && out_answered)
        || (!mark_granting && (mark_left == '0) && (mark_forward_left == '0)
        && (fragment_before == '0) && (ctrl_before == '0)))
        && (!(marked && !out_answered)
        || ((ctrl_before + slots_before == fragment_before)
        && (mark_forward_left + slots_mark == mark_left)
        && (mark_any_local == ((slots_mark != '0) || mark_done_local))
        && (mark_any_forward == ((mark_forward_left != '0) || mark_done_forward))));

    // Only the last fragment of the marked burst ends a burst inside its range
    for (genvar k = 0; k < SEQ_SLOTS; k++) begin : g_seq
      logic [OUTSTANDING_W-1:0] offset;

      assign offset = OUTSTANDING_W'(k) - completed;
      assign mark_inside[k] = !(marked && !out_answered && last_bits[k]
          && (OPEN_W'(offset) >= fragment_before) && (OPEN_W'(offset) < mark_end))
          || (!mark_granting && (OUTSTANDING_W'(k) == mark_last_seq));
    end

    if (PART == 1) begin : g_inside
      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          i_mark_counts : assert (mark_counts);
          i_mark_inside : assert (mark_inside[probe_seq]);
        end
      end
    end

    if (PART == 2) begin : g_order
      always_comb begin
        if (started && rst_n) begin
          assume (&mark_inside);
        end
      end

      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          i_mark_counts : assert (mark_counts);
          i_mark_ends :
          assert (!(marked && !out_answered)
              || ((mark_granting || last_bits[mark_last_seq])
              && ((fragment_before == '0)
              || last_bits[OUTSTANDING_W'(OPEN_W'(completed) + fragment_before - 1'b1)])));

          i_worst :
          assert (READ || ((marked && !out_answered && (fragment_before == '0))
              ? (u_local.worst[watch_id] == mark_worst)
              : ((u_local.worst[watch_id] == RESP_OKAY) || ((u_local.worst[watch_id] == RESP_SLVERR)
              && ((pending != '0) || watch_in_burst) && !last_bits[completed-1'b1]))));
        end
      end
    end
  end

endmodule
