// ============================================================================
// wait.sv : mission wait bound of the whole ow_share
// ============================================================================

module formal_wait
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned IDS_USED   = 2,
    parameter int unsigned BEATS_USED = 4
) (
    input logic clk,
    input logic rst_n,

    // Registers and run control
    input mode_e                           mode,
    input logic  [PORTS-1:0][WEIGHT_W-1:0] weight,
    input logic                            run_start,
    input logic                            run_active,
    input logic                            soft_reset,

    // BIST requests
    input logic                 bist_ar_valid,
    input logic [BIST_ID_W-1:0] bist_ar_id,
    input logic                 bist_aw_valid,
    input logic [BIST_ID_W-1:0] bist_aw_id,
    input logic                 bist_w_valid,

    // Mission ports
    input logic [PORTS-1:0]                   arvalid,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] arid,
    input logic [PORTS-1:0][             7:0] arlen,
    input logic [PORTS-1:0]                   awvalid,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] awid,
    input logic [PORTS-1:0]                   wvalid,
    input logic [PORTS-1:0]                   wlast,
    input logic [PORTS-1:0]                   rready,
    input logic [PORTS-1:0]                   bready,

    // Controller
    input logic                ddr_arready,
    input logic                ddr_awready,
    input logic                ddr_wready,
    input logic                ddr_rvalid,
    input logic [DDR_ID_W-1:0] ddr_rid,
    input logic [         1:0] ddr_rresp,
    input logic                ddr_rlast,
    input logic                ddr_bvalid,
    input logic [DDR_ID_W-1:0] ddr_bid,
    input logic [         1:0] ddr_bresp
);

  localparam int unsigned WAIT_BOUND = 12;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  ow_cfg_if cfg ();
  ow_run_if run ();
  ow_share_ctl_if ctl ();
  ow_bist_axi_if bist ();
  ow_axi_if #(.ID_W(MISSION_ID_W)) tm ();
  ow_axi_if #(.ID_W(MISSION_ID_W)) cpu ();
  ow_axi_if #(.ID_W(DDR_ID_W)) ddr ();

  ow_share u_share (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .run  (run),
      .ctl  (ctl),
      .bist (bist),
      .tm   (tm),
      .cpu  (cpu),
      .ddr  (ddr)
  );

  // Configuration
  assign cfg.mode             = mode;
  assign cfg.seed             = '0;
  assign cfg.bg_word          = '0;
  assign cfg.geometry         = '0;
  assign cfg.ranges           = '0;
  assign cfg.map              = '0;
  assign cfg.diag_index       = '0;
  assign cfg.weight_tm        = weight[PORT_TM];
  assign cfg.weight_cpu       = weight[PORT_CPU];
  assign cfg.share            = '0;
  assign cfg.lane_threshold   = '0;
  assign cfg.row_threshold    = '0;
  assign cfg.col_threshold    = '0;
  assign cfg.bitmap_rank      = '0;
  assign cfg.bitmap_row_first = '0;
  assign cfg.windows          = '0;
  assign cfg.window_commit    = 1'b0;
  assign cfg.window_changed   = '0;
  assign cfg.window_new       = '0;

  assign run.run_start        = run_start;
  assign run.run_active       = run_active;
  assign run.issue_idle       = 1'b1;
  assign run.cmp_busy         = 1'b0;
  assign run.fmap_busy        = 1'b0;
  assign run.halt             = 1'b0;
  assign run.engine_idle      = 1'b1;
  assign ctl.soft_reset       = soft_reset;

  // BIST port
  assign bist.ar_valid        = bist_ar_valid;
  assign bist.ar_id           = bist_ar_id;
  assign bist.ar_addr         = '0;
  assign bist.aw_valid        = bist_aw_valid;
  assign bist.aw_id           = bist_aw_id;
  assign bist.aw_addr         = '0;
  assign bist.w_valid         = bist_w_valid;
  assign bist.w_data          = '0;
  assign bist.w_check         = '0;
  assign bist.r_ready         = 1'b1;
  assign bist.b_ready         = 1'b1;

  // Mission ports, data abstracted away
  assign tm.arvalid           = arvalid[PORT_TM];
  assign tm.arid              = arid[PORT_TM];
  assign tm.araddr            = '0;
  assign tm.arlen             = arlen[PORT_TM];
  assign tm.arsize            = SIZE_BEAT;
  assign tm.arburst           = BURST_INCR;
  assign tm.arlock            = 1'b0;
  assign tm.arcache           = '0;
  assign tm.arprot            = '0;
  assign tm.arqos             = '0;
  assign tm.aruser            = 1'b0;
  assign tm.awvalid           = awvalid[PORT_TM];
  assign tm.awid              = awid[PORT_TM];
  assign tm.awaddr            = '0;
  assign tm.awlen             = '0;
  assign tm.awsize            = SIZE_BEAT;
  assign tm.awburst           = BURST_INCR;
  assign tm.awlock            = 1'b0;
  assign tm.awcache           = '0;
  assign tm.awprot            = '0;
  assign tm.awqos             = '0;
  assign tm.awuser            = 1'b0;
  assign tm.wvalid            = wvalid[PORT_TM];
  assign tm.wdata             = '0;
  assign tm.wstrb             = '1;
  assign tm.wlast             = wlast[PORT_TM];
  assign tm.wuser             = '0;
  assign tm.rready            = rready[PORT_TM];
  assign tm.bready            = bready[PORT_TM];

  assign cpu.arvalid          = arvalid[PORT_CPU];
  assign cpu.arid             = arid[PORT_CPU];
  assign cpu.araddr           = '0;
  assign cpu.arlen            = arlen[PORT_CPU];
  assign cpu.arsize           = SIZE_BEAT;
  assign cpu.arburst          = BURST_INCR;
  assign cpu.arlock           = 1'b0;
  assign cpu.arcache          = '0;
  assign cpu.arprot           = '0;
  assign cpu.arqos            = '0;
  assign cpu.aruser           = 1'b0;
  assign cpu.awvalid          = awvalid[PORT_CPU];
  assign cpu.awid             = awid[PORT_CPU];
  assign cpu.awaddr           = '0;
  assign cpu.awlen            = '0;
  assign cpu.awsize           = SIZE_BEAT;
  assign cpu.awburst          = BURST_INCR;
  assign cpu.awlock           = 1'b0;
  assign cpu.awcache          = '0;
  assign cpu.awprot           = '0;
  assign cpu.awqos            = '0;
  assign cpu.awuser           = 1'b0;
  assign cpu.wvalid           = wvalid[PORT_CPU];
  assign cpu.wdata            = '0;
  assign cpu.wstrb            = '1;
  assign cpu.wlast            = wlast[PORT_CPU];
  assign cpu.wuser            = '0;
  assign cpu.rready           = rready[PORT_CPU];
  assign cpu.bready           = bready[PORT_CPU];

  // Controller
  assign ddr.arready          = ddr_arready;
  assign ddr.awready          = ddr_awready;
  assign ddr.wready           = ddr_wready;
  assign ddr.rvalid           = ddr_rvalid;
  assign ddr.rid              = ddr_rid;
  assign ddr.rdata            = '0;
  assign ddr.rresp            = ddr_rresp;
  assign ddr.rlast            = ddr_rlast;
  assign ddr.ruser            = '0;
  assign ddr.bvalid           = ddr_bvalid;
  assign ddr.bid              = ddr_bid;
  assign ddr.bresp            = ddr_bresp;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Mode and weights are register values held while requests wait.
  logic                            started = 1'b0;
  mode_e                           mode_q;
  logic  [PORTS-1:0][WEIGHT_W-1:0] weight_q;


  always_ff @(posedge clk) begin
    started  <= 1'b1;
    mode_q   <= mode;
    weight_q <= weight;
  end

  always_comb begin
    assume (mode != mode_e'(2'd3));
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (mode == mode_q);
      assume (weight == weight_q);
    end
  end

  // Writes are single beats, so a port master marks every W beat last
  for (genvar p = 0; p < PORTS; p++) begin : g_env
    always_comb begin
      assume ((weight[p] >= WEIGHT_W'(1)) && (weight[p] <= WEIGHT_W'(4)));
      assume ((arid[p] < MISSION_ID_W'(IDS_USED)) && (awid[p] < MISSION_ID_W'(IDS_USED)));
      assume (arlen[p] < 8'(BEATS_USED));
      assume (wlast[p]);
    end
  end

  // Controller IDs stay small too, strays of every source included
  always_comb begin
    assume ((bist_ar_id < BIST_ID_W'(IDS_USED)) && (bist_aw_id < BIST_ID_W'(IDS_USED)));
    assume (ddr_rid[LOCAL_ID_W-1:0] < LOCAL_ID_W'(IDS_USED));
    assume (ddr_bid[LOCAL_ID_W-1:0] < LOCAL_ID_W'(IDS_USED));
  end

  // ==========================================================================
  // Heads and wait counters
  // ==========================================================================
  // The port's oldest request not yet granted is its head. A write is a head
  // only once its first W beat is in the port. A refused head counts every
  // cycle in which the local responder has room, a forwarded one the cycles
  // with the controller ready and, for AW, write-order room. Cycles in which
  // the head's ID is at its outstanding limit do not count.
  logic [PORTS-1:0] port_arready;
  logic [PORTS-1:0] port_awready;
  logic [PORTS-1:0] port_wready;
  logic             refuse;

  assign port_arready = {cpu.arready, tm.arready};
  assign port_awready = {cpu.awready, tm.awready};
  assign port_wready  = {cpu.wready, tm.wready};
  assign refuse       = mode == MODE_OFFLINE;

  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    logic       ar_accept;
    logic       aw_accept;
    logic       w_first;
    logic       ar_grant;
    logic       aw_grant;
    logic       ar_last_grant;
    logic       aw_last_grant;
    logic [2:0] ar_pending;
    logic [2:0] aw_pending;
    logic [2:0] w_firsts;
    logic       w_next_first;
    logic       ar_counted;
    logic       aw_counted;
    logic [3:0] ar_wait;
    logic [3:0] aw_wait;

    assign ar_accept = arvalid[p] && port_arready[p];
    assign aw_accept = awvalid[p] && port_awready[p];
    assign w_first = wvalid[p] && port_wready[p] && w_next_first;
    assign ar_grant = u_share.ar_grant[p];
    assign aw_grant = u_share.aw_grant[p];

    // A request stays pending until its last fragment is granted, and every
    // fragment grant restarts the wait
    assign ar_last_grant = ar_grant && u_share.ar_head[p].last_fragment;
    assign aw_last_grant = aw_grant && u_share.aw_head[p].last_fragment;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ar_pending   <= '0;
        aw_pending   <= '0;
        w_firsts     <= '0;
        w_next_first <= 1'b1;
      end else begin
        ar_pending <= ar_pending + 3'(ar_accept) - 3'(ar_last_grant);
        aw_pending <= aw_pending + 3'(aw_accept) - 3'(aw_last_grant);
        w_firsts   <= w_firsts + 3'(w_first) - 3'(aw_grant);
        if (wvalid[p] && port_wready[p]) begin
          w_next_first <= wlast[p];
        end
      end
    end

    assign ar_counted = u_share.ar_seq_room[p] && (refuse ? u_share.r_local_room[p] : ddr_arready);
    assign aw_counted = u_share.aw_seq_room[p]
        && (refuse ? u_share.b_local_room[p] : (ddr_awready && u_share.worder_room));

    always_ff @(posedge clk) begin
      if (!rst_n || (ar_pending == '0) || ar_grant) begin
        ar_wait <= '0;
      end else if (ar_counted) begin
        ar_wait <= ar_wait + 1'b1;
      end
      if (!rst_n || (aw_pending == '0) || (w_firsts == '0) || aw_grant) begin
        aw_wait <= '0;
      end else if (aw_counted) begin
        aw_wait <= aw_wait + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_ar_wait : assert (ar_wait < 4'(WAIT_BOUND));
        a_aw_wait : assert (aw_wait < 4'(WAIT_BOUND));
      end
    end
  end

endmodule
