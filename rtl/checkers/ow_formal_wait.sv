// ============================================================================
// ow_formal_wait.sv : mission wait bound of one request arbiter
// ============================================================================

module ow_formal_wait
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] mission_valid,
    input logic [PORTS-1:0] mission_refuse,
    input logic [PORTS-1:0] local_room,
    input logic [PORTS-1:0] seq_room,
    input logic             forward_room,
    input logic             ddr_ready,
    input logic             bist_grant,
    input logic [PORTS-1:0] forward_grant,
    input logic [PORTS-1:0] local_grant,
    input logic             ddr_valid,
    input logic [SRC_W-1:0] ddr_source
);

  localparam int unsigned WAIT_BOUND = 12;
  localparam int unsigned HOLD_AT = 11;

  logic reset_seen;
  bit   armed = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  // ==========================================================================
  // Wait counters
  // ==========================================================================
  // A refused head counts every cycle in which the local responder has room,
  // a forwarded one the cycles with the controller ready and write-order
  // room. Cycles at the per-ID outstanding limit do not count.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic       grant;
    logic       eligible;
    logic       counted;
    logic [3:0] wait_count;

    assign grant = forward_grant[p] || local_grant[p];
    assign eligible = seq_room[p] && (local_room[p] || !mission_refuse[p]);
    assign counted  = seq_room[p]
        && (mission_refuse[p] ? local_room[p] : (ddr_ready && forward_room));

    always_ff @(posedge clk) begin
      if (!rst_n || grant) begin
        wait_count <= '0;
      end else if (!mission_valid[p]) begin
        wait_count <= 4'd1;
      end else if (counted && (wait_count != '1)) begin
        wait_count <= wait_count + 1'b1;
      end
    end

    a_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed) wait_count < 4'(WAIT_BOUND))
    else $error("port %0d head waited %0d counted cycles", p, wait_count);

    a_bist_slack :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        bist_grant && mission_valid[p] && eligible |-> wait_count < 4'(HOLD_AT))
    else $error("BIST granted with port %0d head at %0d counted cycles", p, wait_count);

    // Arbiter environment of the formal proof
    a_head_held :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        mission_valid[p] && !grant |=> mission_valid[p])
    else $error("port %0d head left without a grant", p);

    a_eligible_held :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        mission_valid[p] && !grant && eligible |=> eligible || $changed(
        mission_refuse[p]
    ))
    else $error("port %0d head lost its room while waiting", p);

    // ========================================================================
    // Wait to the controller port
    // ========================================================================
    // Counted cycles from the cycle after the controller took the port's
    // previous forwarded fragment, up to and including the cycle in which it
    // takes the next. A forwarded head that arrives while the port has
    // nothing forwarded pending starts at one.
    logic [1:0] in_stage;
    logic       taken;
    logic       pending;
    logic       port_counted;
    logic [3:0] port_wait;
    logic [3:0] port_wait_next;

    assign taken = ddr_valid && ddr_ready && (ddr_source == ((p == PORT_TM) ? SRC_TM : SRC_CPU));
    assign pending = (in_stage != '0) || (mission_valid[p] && !mission_refuse[p]);
    assign port_counted = ddr_ready && forward_room && ((in_stage != '0) || seq_room[p]);
    assign port_wait_next = port_wait + 4'(port_counted);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_stage  <= '0;
        port_wait <= 4'd1;
      end else begin
        in_stage <= in_stage + 2'(forward_grant[p]) - 2'(taken);
        if (taken || !pending) begin
          port_wait <= taken ? 4'd0 : 4'd1;
        end else if (port_counted && (port_wait != '1)) begin
          port_wait <= port_wait_next;
        end
      end
    end

    a_port_wait :
    assert property (@(posedge clk) disable iff (!rst_n || reset_seen || !armed)
        taken |-> port_wait_next <= 4'(WAIT_BOUND))
    else $error("port %0d fragment taken after %0d counted cycles", p, port_wait_next);
  end

endmodule
