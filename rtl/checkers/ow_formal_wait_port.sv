// ============================================================================
// ow_formal_wait_port.sv : mission wait bound from port acceptance
// ============================================================================

module ow_formal_wait_port
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Mission ports
    input logic [PORTS-1:0]      port_arvalid,
    input logic [PORTS-1:0]      port_arready,
    input logic [PORTS-1:0][7:0] port_arlen,
    input logic [PORTS-1:0][1:0] port_arburst,
    input logic [PORTS-1:0]      port_arlock,
    input logic [PORTS-1:0]      port_awvalid,
    input logic [PORTS-1:0]      port_awready,
    input logic [PORTS-1:0][7:0] port_awlen,
    input logic [PORTS-1:0][1:0] port_awburst,
    input logic [PORTS-1:0]      port_awlock,
    input logic [PORTS-1:0]      port_wvalid,
    input logic [PORTS-1:0]      port_wready,

    // Heads and fragment grants of each port
    input logic [PORTS-1:0]      ar_head_valid,
    input logic [PORTS-1:0]      aw_head_valid,
    input logic [PORTS-1:0]      ar_grant,
    input logic [PORTS-1:0][7:0] ar_grant_len,
    input logic [PORTS-1:0]      aw_grant,
    input logic [PORTS-1:0][7:0] aw_grant_len,

    // Counted cycles
    input logic [PORTS-1:0] ar_refuse,
    input logic [PORTS-1:0] aw_refuse,
    input logic [PORTS-1:0] ar_seq_room,
    input logic [PORTS-1:0] aw_seq_room,
    input logic [PORTS-1:0] r_local_room,
    input logic [PORTS-1:0] b_local_room,
    input logic             ddr_arready,
    input logic             ddr_awready,
    input logic             worder_room
);

  localparam int unsigned WAIT_BOUND = 12;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_SLOT_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned BEATS_W = 9;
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
  // Bursts and their fragments
  // ==========================================================================
  // Each channel of a port keeps the beat counts of its accepted bursts in
  // order. A grant takes a fragment of at most two beats from the oldest
  // INCR burst with lock clear, or the whole of any other burst. The burst
  // stays pending until its last beat is granted.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [CHANNELS-1:0]               accept;
    logic [CHANNELS-1:0][ BEATS_W-1:0] accept_beats;
    logic [CHANNELS-1:0]               accept_split;
    logic [CHANNELS-1:0]               grant;
    logic [CHANNELS-1:0][         7:0] grant_len;
    logic [CHANNELS-1:0]               counted;
    logic [CHANNELS-1:0]               waits;
    logic [BALANCE_W-1:0]              w_balance;

    assign accept       = {port_awvalid[p] && port_awready[p], port_arvalid[p] && port_arready[p]};
    assign accept_beats = {BEATS_W'(port_awlen[p]) + 1'b1, BEATS_W'(port_arlen[p]) + 1'b1};
    assign accept_split = {
      (port_awburst[p] == BURST_INCR) && !port_awlock[p],
      (port_arburst[p] == BURST_INCR) && !port_arlock[p]
    };
    assign grant        = {aw_grant[p], ar_grant[p]};
    assign grant_len    = {aw_grant_len[p], ar_grant_len[p]};

    for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
      logic [QUEUE_DEPTH-1:0][BEATS_W-1:0] beats;
      logic [QUEUE_DEPTH-1:0]              split;
      logic [    BEATS_W-1:0]              granted;
      logic [                2:0]          pending;
      logic [    BEATS_W-1:0]              oldest_left;
      logic [    BEATS_W-1:0]              fragment_beats;
      logic                                last_grant;
      logic                                push;
      logic [   QUEUE_SLOT_W-1:0]          push_slot;
      logic [                3:0]          wait_count;

      assign oldest_left = beats[0] - granted;
      assign fragment_beats = (split[0] && (oldest_left > BEATS_W'(FRAGMENT_BEATS)))
          ? BEATS_W'(FRAGMENT_BEATS) : oldest_left;
      assign last_grant = grant[c] && (fragment_beats == oldest_left);
      assign push = accept[c] && (last_grant ? (pending != '0) : (pending < 3'(QUEUE_DEPTH)));
      assign push_slot = QUEUE_SLOT_W'(last_grant ? (pending - 1'b1) : pending);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          beats   <= '0;
          split   <= '0;
          pending <= '0;
          granted <= '0;
        end else begin
          if (last_grant) begin
            for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
              beats[i] <= beats[i+1];
            end
            split <= split >> 1;
            beats[QUEUE_DEPTH-1] <= '0;
            granted <= '0;
          end else if (grant[c]) begin
            granted <= granted + fragment_beats;
          end
          if (push) begin
            beats[push_slot] <= accept_beats[c];
            split[push_slot] <= accept_split[c];
          end
          pending <= pending + 3'(accept[c]) - 3'(last_grant);
        end
      end

      a_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
          pending <= 3'(QUEUE_DEPTH))
      else $error("port %0d channel %0d holds %0d bursts", p, c, pending);

      a_fragment :
      assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
          grant[c] |-> (pending != '0) && (BEATS_W'(grant_len[c]) + 1'b1 == fragment_beats))
      else $error("port %0d channel %0d granted %0d beats, %0d expected", p, c,
                  grant_len[c] + 1, fragment_beats);

      // A refused head counts every cycle in which the local responder has
      // room, a forwarded one the cycles with the controller ready and, for
      // AW, write-order room. Cycles at the per-ID limit do not count.
      always_ff @(posedge clk) begin
        if (!rst_n || !waits[c] || grant[c]) begin
          wait_count <= '0;
        end else if (counted[c] && (wait_count != '1)) begin
          wait_count <= wait_count + 1'b1;
        end
      end

      a_wait :
      assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
          wait_count < 4'(WAIT_BOUND))
      else $error("port %0d channel %0d fragment waited %0d counted cycles", p, c, wait_count);
    end

    // A fragment waits from the cycle it is the head of its port, a write
    // fragment only once its first W beat is in the port as well
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w_balance <= '0;
      end else begin
        w_balance <= w_balance + BALANCE_W'(port_wvalid[p] && port_wready[p])
            - (aw_grant[p] ? BALANCE_W'(g_channel[1].fragment_beats) : '0);
      end
    end

    assign waits[0] = (g_channel[0].pending != '0) && ar_head_valid[p];
    assign waits[1] = (g_channel[1].pending != '0) && aw_head_valid[p]
        && !w_balance[BALANCE_W-1] && (w_balance != '0);
    assign counted[0] = ar_seq_room[p] && (ar_refuse[p] ? r_local_room[p] : ddr_arready);
    assign counted[1] = aw_seq_room[p]
        && (aw_refuse[p] ? b_local_room[p] : (ddr_awready && worder_room));
  end

endmodule
