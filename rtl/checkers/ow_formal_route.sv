// ============================================================================
// ow_formal_route.sv : response routing and per-ID order of ow_share
// ============================================================================

module ow_formal_route
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Mission ports
    input logic [PORTS-1:0]                   port_arvalid,
    input logic [PORTS-1:0]                   port_arready,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] port_arid,
    input logic [PORTS-1:0]                   port_awvalid,
    input logic [PORTS-1:0]                   port_awready,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] port_awid,
    input logic [PORTS-1:0]                   port_rvalid,
    input logic [PORTS-1:0]                   port_rready,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] port_rid,
    input logic [PORTS-1:0]                   port_rlast,
    input logic [PORTS-1:0]                   port_bvalid,
    input logic [PORTS-1:0]                   port_bready,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] port_bid,

    // BIST port
    input logic                 bist_ar_grant,
    input logic [BIST_ID_W-1:0] bist_ar_id,
    input logic                 bist_aw_grant,
    input logic [BIST_ID_W-1:0] bist_aw_id,
    input logic                 bist_r_valid,
    input logic [BIST_ID_W-1:0] bist_r_id,
    input logic                 bist_r_last,
    input logic                 bist_b_valid,
    input logic [BIST_ID_W-1:0] bist_b_id,

    // Grants and completions of each port, read then write
    input logic [PORTS-1:0]                   ar_grant,
    input logic [PORTS-1:0]                   ar_local_grant,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] ar_grant_id,
    input logic [PORTS-1:0]                   ar_grant_last,
    input logic [PORTS-1:0]                   aw_grant,
    input logic [PORTS-1:0]                   aw_local_grant,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] aw_grant_id,
    input logic [PORTS-1:0]                   aw_grant_last,
    input logic [PORTS-1:0]                   r_ctrl_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] r_ctrl_done_id,
    input logic [PORTS-1:0]                   r_local_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] r_local_done_id,
    input logic [PORTS-1:0]                   b_ctrl_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] b_ctrl_done_id,
    input logic [PORTS-1:0]                   b_local_done,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] b_local_done_id
);

  localparam int unsigned OPEN_W = 7;
  localparam int unsigned KINDS = 64;
  localparam int unsigned KIND_W = $clog2(KINDS);
  localparam int unsigned CHANNELS = 2;

  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Open requests per port and ID
  // ==========================================================================
  // A request is open from its acceptance at the port until its last
  // response beat leaves the port.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [MISSION_IDS-1:0][OPEN_W-1:0] read_open;
    logic [MISSION_IDS-1:0][OPEN_W-1:0] write_open;

    for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
      logic read_in;
      logic read_out;
      logic write_in;
      logic write_out;

      assign read_in = port_arvalid[p] && port_arready[p] && (port_arid[p] == MISSION_ID_W'(id));
      assign read_out  = port_rvalid[p] && port_rready[p] && port_rlast[p]
          && (port_rid[p] == MISSION_ID_W'(id));
      assign write_in = port_awvalid[p] && port_awready[p] && (port_awid[p] == MISSION_ID_W'(id));
      assign write_out = port_bvalid[p] && port_bready[p] && (port_bid[p] == MISSION_ID_W'(id));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_open[id]  <= '0;
          write_open[id] <= '0;
        end else begin
          read_open[id]  <= read_open[id] + OPEN_W'(read_in) - OPEN_W'(read_out);
          write_open[id] <= write_open[id] + OPEN_W'(write_in) - OPEN_W'(write_out);
        end
      end
    end

    a_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        port_rvalid[p] |-> read_open[port_rid[p]] != '0)
    else $error("port %0d R with ID %0d it did not request", p, port_rid[p]);

    a_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        port_bvalid[p] |-> write_open[port_bid[p]] != '0)
    else $error("port %0d B with ID %0d it did not request", p, port_bid[p]);
  end

  // ==========================================================================
  // BIST responses
  // ==========================================================================
  // IDs dropped by a soft reset stay open here, which only weakens the check.
  logic [ READ_IDS-1:0] bist_read_open;
  logic [WRITE_IDS-1:0] bist_write_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_read_open  <= '0;
      bist_write_open <= '0;
    end else begin
      // A grant may reuse the ID whose response leaves in the same cycle
      if (bist_r_valid && bist_r_last) begin
        bist_read_open[bist_r_id] <= 1'b0;
      end
      if (bist_ar_grant) begin
        bist_read_open[bist_ar_id] <= 1'b1;
      end
      if (bist_b_valid) begin
        bist_write_open[bist_b_id[WRITE_ID_W-1:0]] <= 1'b0;
      end
      if (bist_aw_grant && (bist_aw_id < BIST_ID_W'(WRITE_IDS))) begin
        bist_write_open[bist_aw_id[WRITE_ID_W-1:0]] <= 1'b1;
      end
    end
  end

  a_bist_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_r_valid |-> bist_read_open[bist_r_id])
  else $error("BIST R with ID %0d not outstanding", bist_r_id);

  a_bist_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
      bist_b_valid |-> (bist_b_id < BIST_ID_W'(WRITE_IDS))
      && bist_write_open[bist_b_id[WRITE_ID_W-1:0]])
  else $error("BIST B with ID %0d not outstanding", bist_b_id);

  // ==========================================================================
  // Local and forwarded answers in request order
  // ==========================================================================
  // Each fragment grant queues whether it is answered locally and whether it
  // ends its burst. Each completion at the port's merge must be of the kind at
  // the head of its ID's queue, and the port answers a burst only once the
  // merge has completed its last fragment.
  logic [CHANNELS-1:0][PORTS-1:0]                   grant;
  logic [CHANNELS-1:0][PORTS-1:0]                   grant_local;
  logic [CHANNELS-1:0][PORTS-1:0]                   grant_last;
  logic [CHANNELS-1:0][PORTS-1:0]                   burst_out;
  logic [CHANNELS-1:0][PORTS-1:0][MISSION_ID_W-1:0] burst_out_id;
  logic [CHANNELS-1:0][PORTS-1:0][MISSION_ID_W-1:0] grant_id;
  logic [CHANNELS-1:0][PORTS-1:0]                   ctrl_done;
  logic [CHANNELS-1:0][PORTS-1:0][MISSION_ID_W-1:0] ctrl_done_id;
  logic [CHANNELS-1:0][PORTS-1:0]                   local_done;
  logic [CHANNELS-1:0][PORTS-1:0][MISSION_ID_W-1:0] local_done_id;

  assign grant         = {aw_grant, ar_grant};
  assign grant_local   = {aw_local_grant, ar_local_grant};
  assign grant_last    = {aw_grant_last, ar_grant_last};
  assign burst_out     = {port_bvalid & port_bready, port_rvalid & port_rready & port_rlast};
  assign burst_out_id  = {port_bid, port_rid};
  assign grant_id      = {aw_grant_id, ar_grant_id};
  assign ctrl_done     = {b_ctrl_done, r_ctrl_done};
  assign ctrl_done_id  = {b_ctrl_done_id, r_ctrl_done_id};
  assign local_done    = {b_local_done, r_local_done};
  assign local_done_id = {b_local_done_id, r_local_done_id};

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
        logic [ KINDS-1:0] kinds;
        logic [ KINDS-1:0] lasts;
        logic [KIND_W-1:0] write_ptr;
        logic [KIND_W-1:0] read_ptr;
        logic [  KIND_W:0] held;
        logic              push;
        logic              pop_ctrl;
        logic              pop_local;
        logic              pop_last;
        logic              answer;
        logic [OPEN_W-1:0] whole;

        assign push      = grant[ch][p] && (grant_id[ch][p] == MISSION_ID_W'(id));
        assign pop_ctrl  = ctrl_done[ch][p] && (ctrl_done_id[ch][p] == MISSION_ID_W'(id));
        assign pop_local = local_done[ch][p] && (local_done_id[ch][p] == MISSION_ID_W'(id));
        assign pop_last  = (pop_ctrl || pop_local) && lasts[read_ptr];
        assign answer    = burst_out[ch][p] && (burst_out_id[ch][p] == MISSION_ID_W'(id));

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            write_ptr <= '0;
            read_ptr  <= '0;
            held      <= '0;
            whole     <= '0;
          end else begin
            if (push) begin
              kinds[write_ptr] <= grant_local[ch][p];
              lasts[write_ptr] <= grant_last[ch][p];
              write_ptr        <= write_ptr + 1'b1;
            end
            if (pop_ctrl || pop_local) begin
              read_ptr <= read_ptr + 1'b1;
            end
            held  <= held + (KIND_W + 1)'(push) - (KIND_W + 1)'(pop_ctrl || pop_local);
            whole <= whole + OPEN_W'(pop_last) - OPEN_W'(answer);
          end
        end

        a_one_completion :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) !(pop_ctrl && pop_local))
        else $error("channel %0d port %0d ID %0d completed twice in a cycle", ch, p, id);

        a_completion_granted :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
            pop_ctrl || pop_local |-> held != '0)
        else $error("channel %0d port %0d ID %0d completed without a grant", ch, p, id);

        a_in_order :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
            (pop_ctrl || pop_local) && (held != '0) |-> kinds[read_ptr] == pop_local)
        else $error("channel %0d port %0d ID %0d answered out of request order", ch, p, id);

        a_whole :
        assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
            answer |-> (whole != '0) || pop_last)
        else $error("channel %0d port %0d ID %0d answered before its last fragment", ch, p, id);
      end
    end
  end

endmodule
