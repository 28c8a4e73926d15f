// ============================================================================
// route_merge.sv : per-ID response order at one port merge
// ============================================================================

module formal_route_merge
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter bit          READ     = 1'b1,
    parameter int unsigned IDS_USED = 2
) (
    input logic clk,
    input logic rst_n,

    // Grant of the port's head
    input logic                    grant,
    input logic                    grant_local,
    input logic [MISSION_ID_W-1:0] grant_id,
    input logic [             7:0] grant_len,

    // Write data of a local slot drained at the port
    input logic                    w_done,
    input logic [LOCAL_SLOT_W-1:0] w_done_slot,

    // Controller response at the head of its stage
    input logic                    ctrl_in_valid,
    input logic [MISSION_ID_W-1:0] ctrl_id,
    input logic [             1:0] ctrl_resp,
    input logic                    ctrl_last,

    input logic out_ready,

    // Watched ID and the request marked on it
    input logic [MISSION_ID_W-1:0] watch_id,
    input logic                    mark
);

  localparam int unsigned OPEN_W = OUTSTANDING_W + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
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
      .ctrl_done    (ctrl_done),
      .ctrl_done_id (ctrl_done_id),
      .local_done   (local_done),
      .local_done_id(local_done_id),
      .room         (room),
      .forwarded    (forwarded),
      .issue_seq    (issue_seq),
      .complete_seq (complete_seq),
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
      .room         (local_room),
      .free_slot    (free_slot),
      .w_done       (w_done),
      .w_done_slot  (w_done_slot),
      .complete_seq (complete_seq),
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
  // a forwarded request, as in ow_share_route
  assign ctrl_valid = ctrl_in_valid && forwarded[ctrl_id];

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic                    started = 1'b0;
  logic                    ctrl_held;
  logic [MISSION_ID_W-1:0] ctrl_id_q;
  logic [             1:0] ctrl_resp_q;
  logic                    ctrl_last_q;
  logic [MISSION_ID_W-1:0] watch_id_q;


  always_ff @(posedge clk) begin
    started     <= 1'b1;
    ctrl_held   <= rst_n && ctrl_valid && !ctrl_ready;
    ctrl_id_q   <= ctrl_id;
    ctrl_resp_q <= ctrl_resp;
    ctrl_last_q <= ctrl_last;
    watch_id_q  <= watch_id;
  end

  // The arbiter grants only with per-ID room and, for a local answer, a free
  // slot. The response stage holds its head until taken. A local write's
  // data drains once, after its grant.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_id == watch_id_q);
    end
    assume (grant_id < MISSION_ID_W'(IDS_USED));
    assume (ctrl_id < MISSION_ID_W'(IDS_USED));
    assume (grant_len < 8'd4);
    if (grant) begin
      assume (room[grant_id]);
      assume (!grant_local || local_room);
    end
    if (ctrl_held) begin
      assume (ctrl_in_valid && (ctrl_id == ctrl_id_q) && (ctrl_resp == ctrl_resp_q)
          && (ctrl_last == ctrl_last_q));
    end
    if (w_done) begin
      assume (u_local.slot_valid[w_done_slot] && !u_local.slot_w_done[w_done_slot]);
    end
  end

  // ==========================================================================
  // Open requests
  // ==========================================================================
  logic [MISSION_IDS-1:0][OPEN_W-1:0] open;
  logic [     OPEN_W-1:0]             forward_open;
  logic                               out_done;
  logic                               watch_grant;
  logic                               watch_ctrl_done;
  logic                               watch_out;
  logic                               watch_out_done;

  assign out_done        = out_valid && out_ready && out_last;
  assign watch_grant     = grant && (grant_id == watch_id);
  assign watch_ctrl_done = ctrl_done && (ctrl_done_id == watch_id);
  assign watch_out       = out_valid && (out_id == watch_id);
  assign watch_out_done  = watch_out && out_ready && out_last;

  for (genvar id = 0; id < MISSION_IDS; id++) begin : g_open
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open[id] <= '0;
      end else begin
        open[id] <= open[id] + OPEN_W'(grant && (grant_id == MISSION_ID_W'(id)))
            - OPEN_W'(out_done && (out_id == MISSION_ID_W'(id)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_open <= '0;
    end else begin
      forward_open <= forward_open + OPEN_W'(watch_grant && !grant_local)
          - OPEN_W'(watch_ctrl_done);
    end
  end

  // ==========================================================================
  // Marked request
  // ==========================================================================
  logic              marked;
  logic              local_answer;
  logic              ctrl_answered;
  logic              out_answered;
  logic [OPEN_W-1:0] ctrl_before;
  logic [OPEN_W-1:0] out_before;
  logic              ctrl_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked        <= 1'b0;
      local_answer  <= 1'b0;
      ctrl_answered <= 1'b0;
      out_answered  <= 1'b0;
      ctrl_before   <= '0;
      out_before    <= '0;
    end else begin
      if (!marked && mark && watch_grant) begin
        marked       <= 1'b1;
        local_answer <= grant_local;
        ctrl_before  <= forward_open - OPEN_W'(watch_ctrl_done);
        out_before   <= open[watch_id] - OPEN_W'(watch_out_done);
      end
      if (marked && !local_answer && !ctrl_answered && watch_ctrl_done) begin
        if (ctrl_before == '0) begin
          ctrl_answered <= 1'b1;
        end else begin
          ctrl_before <= ctrl_before - 1'b1;
        end
      end
      if (marked && !out_answered && watch_out_done) begin
        if (out_before == '0) begin
          out_answered <= 1'b1;
        end else begin
          out_before <= out_before - 1'b1;
        end
      end
    end
  end

  // The controller tags the marked response and no other of the watched ID
  assign ctrl_tag = marked && !local_answer && !ctrl_answered && (ctrl_before == '0);

  always_comb begin
    if (rst_n && ctrl_in_valid && (ctrl_id == watch_id)) begin
      assume (ctrl_resp == (ctrl_tag ? RESP_EXOKAY : RESP_OKAY));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_owned : assert (!out_valid || (open[out_id] != '0));
      a_in_place :
      assert (!(marked && !out_answered && watch_out && (out_before == '0))
          || (out_resp == (local_answer ? RESP_SLVERR : RESP_EXOKAY)));
      a_nothing_overtakes :
      assert (!(marked && !out_answered && watch_out && (out_before != '0))
          || (out_resp != RESP_EXOKAY));
    end
  end

endmodule
