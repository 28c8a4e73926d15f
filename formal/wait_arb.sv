// ============================================================================
// wait_arb.sv : wait bound of one request channel arbiter
// ============================================================================

module formal_wait_arb
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter bit WRITE = 1'b1,
    parameter bit MIXED = 1'b0,
    parameter bit FLIP  = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [PORTS-1:0][WEIGHT_W-1:0] weight,
    input logic                           bist_valid,
    input logic                           bist_allowed,
    input logic                           bist_data_room,
    input logic [PORTS-1:0]               mission_valid,
    input logic [PORTS-1:0]               refuse,
    input logic [PORTS-1:0]               local_room,
    input logic [PORTS-1:0]               seq_room,
    input logic                           worder_room,
    input logic                           ddr_ready
);

  localparam int unsigned WAIT_BOUND = 12;

  // ==========================================================================
  // Arbiter and controller stage
  // ==========================================================================
  logic                 bist_grant;
  logic     [PORTS-1:0] forward_grant;
  logic     [PORTS-1:0] local_grant;
  logic     [PORTS-1:0] grant;
  logic                 ddr_valid;
  ddr_req_t             ddr_req;
  logic                 forward_room;
  logic                 bist_room;

  ow_share_req u_req (
      .clk           (clk),
      .rst_n         (rst_n),
      .weight        (weight),
      .bist_valid    (bist_valid),
      .bist_id       ('0),
      .bist_addr     ('0),
      .bist_allowed  (bist_allowed),
      .bist_room     (bist_room),
      .mission_valid (mission_valid),
      .mission_head  ('0),
      .mission_refuse(refuse),
      .local_room    (local_room),
      .seq_room      (seq_room),
      .forward_room  (forward_room),
      .bist_grant    (bist_grant),
      .forward_grant (forward_grant),
      .local_grant   (local_grant),
      .ddr_valid     (ddr_valid),
      .ddr_ready     (ddr_ready),
      .ddr_req       (ddr_req)
  );

  assign grant = forward_grant | local_grant;

  // Write-order room gates the BIST and forwarded writes alike
  assign forward_room = !WRITE || worder_room;
  assign bist_room    = !WRITE || (worder_room && bist_data_room);

  // ==========================================================================
  // Reset and previous values
  // ==========================================================================
  logic             started = 1'b0;
  logic [PORTS-1:0] refuse_q;
  logic [PORTS-1:0] waiting_q;
  logic [PORTS-1:0] eligible_q;
  logic [PORTS-1:0] flipped_q;

  always_ff @(posedge clk) begin
    started    <= 1'b1;
    refuse_q   <= refuse;
    flipped_q  <= started ? (refuse ^ refuse_q) : '0;
    waiting_q  <= rst_n ? (mission_valid & ~grant) : '0;
    eligible_q <= seq_room & (local_room | ~refuse);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The port stage holds its head until the grant. Only the port's own grants
  // use up its per-ID room and its local responder slots, so once the head is
  // eligible it stays so until granted. The weights may change in any cycle.
  // Online, the firewall can refuse the head of one port and forward the
  // other, which MIXED allows. A window commit or a mode change can turn a
  // waiting head from refused to forwarded or back, which FLIP allows in any
  // cycle but the one after another change, since each takes a register
  // write.
  always_comb begin
    if (!MIXED) begin
      assume (refuse[PORT_TM] == refuse[PORT_CPU]);
    end
    if (!started) begin
      assume (!rst_n);
    end else if (!FLIP) begin
      assume (refuse == refuse_q);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_env
    always_comb begin
      if (started && flipped_q[p]) begin
        assume (refuse[p] == refuse_q[p]);
      end
      assume ((weight[p] >= WEIGHT_W'(1)) && (weight[p] <= WEIGHT_W'(4)));
      if (started && rst_n && waiting_q[p]) begin
        assume (mission_valid[p]);
        if (eligible_q[p]) begin
          assume (seq_room[p] && (local_room[p] || !refuse[p]));
        end
      end
    end
  end

  // ==========================================================================
  // Wait counters
  // ==========================================================================
  // A refused head counts every cycle in which it is eligible, a forwarded
  // one only cycles with the controller ready and write-order room. A head
  // that arrives at a port with no head starts at one, for the cycle
  // between its burst's handshake at the port and its arrival.
  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    logic       counted;
    logic       eligible;
    logic [3:0] wait_count;

    assign counted  = seq_room[p] && (refuse[p] ? local_room[p] : (ddr_ready && forward_room));
    assign eligible = mission_valid[p] && seq_room[p] && (local_room[p] || !refuse[p]);

    always_ff @(posedge clk) begin
      if (!rst_n || grant[p]) begin
        wait_count <= '0;
      end else if (!mission_valid[p]) begin
        wait_count <= 4'd1;
      end else if (counted) begin
        wait_count <= wait_count + 1'b1;
      end
    end

    // A BIST grant leaves the waiting head a counted cycle for its own
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_wait : assert (wait_count < 4'(WAIT_BOUND));
        a_bist_slack : assert (!(bist_grant && eligible && (wait_count >= 4'(WAIT_BOUND - 1))));
      end
    end
  end

  // ==========================================================================
  // Wait to the controller port
  // ==========================================================================
  // The wait of a forwarded fragment as seen at the ports: counted cycles
  // from the cycle after the controller took the port's previous fragment,
  // or from the cycle after its burst's address handshake at the port, up
  // to and including the cycle in which the controller takes it. The
  // handshake at the port is not modelled, so a forwarded head that arrives
  // while the port has nothing forwarded pending starts with one counted
  // cycle, as does a head that a flip forwards.
  logic [SRC_W-1:0] ddr_source;

  assign ddr_source = ddr_req.id[DDR_ID_W-1-:SRC_W];

  for (genvar p = 0; p < PORTS; p++) begin : g_port_wait
    logic [1:0] in_stage;
    logic       taken;
    logic       pending;
    logic       port_counted;
    logic [3:0] port_wait;
    logic [3:0] port_wait_next;

    assign taken = ddr_valid && ddr_ready && (ddr_source == ((p == PORT_TM) ? SRC_TM : SRC_CPU));
    assign pending = (in_stage != '0) || (mission_valid[p] && !refuse[p]);
    assign port_counted = ddr_ready && (!WRITE || worder_room) && ((in_stage != '0) || seq_room[p]);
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

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_port_wait : assert (!taken || (port_wait_next <= 4'(WAIT_BOUND)));
      end
    end
  end

endmodule
