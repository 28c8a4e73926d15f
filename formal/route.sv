// ============================================================================
// route.sv : response routing and per-ID order of ow_share
// ============================================================================

module formal_route
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned IDS_USED   = 2,
    parameter int unsigned BEATS_USED = FRAGMENT_BEATS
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
    input logic [         1:0] ddr_bresp,

    // Watched port and ID, and the request marked on it
    input logic                    watch_port,
    input logic [MISSION_ID_W-1:0] watch_id,
    input logic                    mark_read,
    input logic                    mark_write
);

  localparam int unsigned OPEN_W = 6;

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
  logic started = 1'b0;


  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (mode != mode_e'(2'd3));
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Reads are at most one fragment long, so every request has one grant.
  // The order of fragments is checked by route_merge.
  for (genvar p = 0; p < PORTS; p++) begin : g_env
    always_comb begin
      assume ((weight[p] >= WEIGHT_W'(1)) && (weight[p] <= WEIGHT_W'(4)));
      assume ((arid[p] < MISSION_ID_W'(IDS_USED)) && (awid[p] < MISSION_ID_W'(IDS_USED)));
      assume (arlen[p] < 8'(BEATS_USED));
    end
  end

  // Controller IDs stay small too, strays of every source included
  always_comb begin
    assume ((bist_ar_id < BIST_ID_W'(IDS_USED)) && (bist_aw_id < BIST_ID_W'(IDS_USED)));
    assume (ddr_rid[LOCAL_ID_W-1:0] < LOCAL_ID_W'(IDS_USED));
    assume (ddr_bid[LOCAL_ID_W-1:0] < LOCAL_ID_W'(IDS_USED));
  end

  // ==========================================================================
  // Port view
  // ==========================================================================
  logic [PORTS-1:0]                   port_arready;
  logic [PORTS-1:0]                   port_awready;
  logic [PORTS-1:0]                   port_rvalid;
  logic [PORTS-1:0][MISSION_ID_W-1:0] port_rid;
  logic [PORTS-1:0][             1:0] port_rresp;
  logic [PORTS-1:0]                   port_rlast;
  logic [PORTS-1:0]                   port_bvalid;
  logic [PORTS-1:0][MISSION_ID_W-1:0] port_bid;
  logic [PORTS-1:0][             1:0] port_bresp;

  assign port_arready = {cpu.arready, tm.arready};
  assign port_awready = {cpu.awready, tm.awready};
  assign port_rvalid  = {cpu.rvalid, tm.rvalid};
  assign port_rid     = {cpu.rid, tm.rid};
  assign port_rresp   = {cpu.rresp, tm.rresp};
  assign port_rlast   = {cpu.rlast, tm.rlast};
  assign port_bvalid  = {cpu.bvalid, tm.bvalid};
  assign port_bid     = {cpu.bid, tm.bid};
  assign port_bresp   = {cpu.bresp, tm.bresp};

  // ==========================================================================
  // Open requests per port and ID
  // ==========================================================================
  // A request is open from its acceptance at the port until its last
  // response beat leaves the port.
  logic [PORTS-1:0][MISSION_IDS-1:0][OPEN_W-1:0] read_open;
  logic [PORTS-1:0][MISSION_IDS-1:0][OPEN_W-1:0] write_open;

  for (genvar p = 0; p < PORTS; p++) begin : g_open
    for (genvar id = 0; id < MISSION_IDS; id++) begin : g_id
      logic read_in;
      logic read_out;
      logic write_in;
      logic write_out;

      assign read_in = arvalid[p] && port_arready[p] && (arid[p] == MISSION_ID_W'(id));
      assign read_out  = port_rvalid[p] && rready[p] && port_rlast[p]
          && (port_rid[p] == MISSION_ID_W'(id));
      assign write_in = awvalid[p] && port_awready[p] && (awid[p] == MISSION_ID_W'(id));
      assign write_out = port_bvalid[p] && bready[p] && (port_bid[p] == MISSION_ID_W'(id));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_open[p][id]  <= '0;
          write_open[p][id] <= '0;
        end else begin
          read_open[p][id]  <= read_open[p][id] + OPEN_W'(read_in) - OPEN_W'(read_out);
          write_open[p][id] <= write_open[p][id] + OPEN_W'(write_in) - OPEN_W'(write_out);
        end
      end
    end

    // A port sees responses of its own open requests only
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_read_owned : assert (!port_rvalid[p] || (read_open[p][port_rid[p]] != '0));
        a_write_owned : assert (!port_bvalid[p] || (write_open[p][port_bid[p]] != '0));
      end
    end
  end

  // ==========================================================================
  // BIST responses
  // ==========================================================================
  // A BIST ID is open from its grant at the head of the BIST request stage
  // until its response reaches issue. IDs dropped by a soft reset stay open
  // here, which only weakens the check.
  logic [ READ_IDS-1:0] bist_read_open;
  logic [WRITE_IDS-1:0] bist_write_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_read_open  <= '0;
      bist_write_open <= '0;
    end else begin
      // A grant may reuse the ID whose response leaves in the same cycle
      if (bist.r_valid && bist.r_last) begin
        bist_read_open[bist.r_id] <= 1'b0;
      end
      if (u_share.bist_ar_grant) begin
        bist_read_open[u_share.stage_ar.id] <= 1'b1;
      end
      if (bist.b_valid) begin
        bist_write_open[bist.b_id[WRITE_ID_W-1:0]] <= 1'b0;
      end
      if (u_share.bist_aw_grant) begin
        bist_write_open[u_share.stage_aw.req.id[WRITE_ID_W-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_bist_read_owned : assert (!bist.r_valid || bist_read_open[bist.r_id]);
      a_bist_write_owned :
      assert (!bist.b_valid
          || ((bist.b_id < BIST_ID_W'(WRITE_IDS)) && bist_write_open[bist.b_id[WRITE_ID_W-1:0]]));
    end
  end

  // ==========================================================================
  // Order of one port and ID
  // ==========================================================================
  // One request of the watched port and ID is marked when it is accepted.
  // The controller tags the response of a marked forwarded request with
  // EXOKAY and answers every other request of that ID with OKAY, and a local
  // answer is SLVERR. The marked response must leave the port right after
  // the responses of the requests accepted before it.
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  logic                    watch_port_q;
  logic [MISSION_ID_W-1:0] watch_id_q;
  logic [    DDR_ID_W-1:0] watch_ddr_id;

  always_ff @(posedge clk) begin
    watch_port_q <= watch_port;
    watch_id_q   <= watch_id;
  end

  always_comb begin
    if (started) begin
      assume ((watch_port == watch_port_q) && (watch_id == watch_id_q));
    end
  end

  assign watch_ddr_id = {
    (watch_port == 1'(PORT_TM)) ? SRC_TM : SRC_CPU, (LOCAL_ID_W - MISSION_ID_W)'(0), watch_id
  };

  // Channel 0 is read, channel 1 is write
  localparam int unsigned CHANNELS = 2;

  logic [CHANNELS-1:0]                   ch_mark;
  logic [CHANNELS-1:0]                   ch_accept;
  logic [CHANNELS-1:0][MISSION_ID_W-1:0] ch_accept_id;
  logic [CHANNELS-1:0]                   ch_grant;
  logic [CHANNELS-1:0]                   ch_grant_local;
  logic [CHANNELS-1:0][MISSION_ID_W-1:0] ch_grant_id;
  logic [CHANNELS-1:0]                   ch_ddr_request;
  logic [CHANNELS-1:0][    DDR_ID_W-1:0] ch_ddr_request_id;
  logic [CHANNELS-1:0]                   ch_ddr_valid;
  logic [CHANNELS-1:0]                   ch_ddr_ready;
  logic [CHANNELS-1:0][    DDR_ID_W-1:0] ch_ddr_id;
  logic [CHANNELS-1:0][             1:0] ch_ddr_resp;
  logic [CHANNELS-1:0]                   ch_ddr_last;
  logic [CHANNELS-1:0]                   ch_port_valid;
  logic [CHANNELS-1:0]                   ch_port_ready;
  logic [CHANNELS-1:0][MISSION_ID_W-1:0] ch_port_id;
  logic [CHANNELS-1:0][             1:0] ch_port_resp;
  logic [CHANNELS-1:0]                   ch_port_last;

  assign ch_mark = {mark_write, mark_read};
  assign ch_accept = {
    awvalid[watch_port] && port_awready[watch_port], arvalid[watch_port] && port_arready[watch_port]
  };
  assign ch_accept_id = {awid[watch_port], arid[watch_port]};
  assign ch_grant = {u_share.aw_grant[watch_port], u_share.ar_grant[watch_port]};
  assign ch_grant_local = {u_share.aw_local_grant[watch_port], u_share.ar_local_grant[watch_port]};
  assign ch_grant_id = {u_share.aw_head[watch_port].id, u_share.ar_head[watch_port].id};
  assign ch_ddr_request = {ddr.awvalid && ddr.awready, ddr.arvalid && ddr.arready};
  assign ch_ddr_request_id = {ddr.awid, ddr.arid};
  assign ch_ddr_valid = {ddr_bvalid, ddr_rvalid};
  assign ch_ddr_ready = {ddr.bready, ddr.rready};
  assign ch_ddr_id = {ddr_bid, ddr_rid};
  assign ch_ddr_resp = {ddr_bresp, ddr_rresp};
  assign ch_ddr_last = {1'b1, ddr_rlast};
  assign ch_port_valid = {port_bvalid[watch_port], port_rvalid[watch_port]};
  assign ch_port_ready = {bready[watch_port], rready[watch_port]};
  assign ch_port_id = {port_bid[watch_port], port_rid[watch_port]};
  assign ch_port_resp = {port_bresp[watch_port], port_rresp[watch_port]};
  assign ch_port_last = {1'b1, port_rlast[watch_port]};

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_order
    logic              accept_watch;
    logic              ddr_watch;
    logic              ddr_done;
    logic              port_watch;
    logic              port_done;
    logic [       2:0] pending;
    logic [OPEN_W-1:0] port_open;
    logic [OPEN_W-1:0] forward_open;
    logic [OPEN_W-1:0] ddr_open;

    assign accept_watch = ch_accept[ch] && (ch_accept_id[ch] == watch_id);
    assign ddr_watch    = ch_ddr_valid[ch] && (ch_ddr_id[ch] == watch_ddr_id);
    assign ddr_done     = ddr_watch && ch_ddr_ready[ch] && ch_ddr_last[ch];
    assign port_watch   = ch_port_valid[ch] && (ch_port_id[ch] == watch_id);
    assign port_done    = port_watch && ch_port_ready[ch] && ch_port_last[ch];

    // Counts of the watched ID
    logic forward_watch;
    logic request_watch;

    assign forward_watch = ch_grant[ch] && !ch_grant_local[ch] && (ch_grant_id[ch] == watch_id);
    assign request_watch = ch_ddr_request[ch] && (ch_ddr_request_id[ch] == watch_ddr_id);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending      <= '0;
        port_open    <= '0;
        forward_open <= '0;
        ddr_open     <= '0;
      end else begin
        pending      <= pending + 3'(ch_accept[ch]) - 3'(ch_grant[ch]);
        port_open    <= port_open + OPEN_W'(accept_watch) - OPEN_W'(port_done);
        forward_open <= forward_open + OPEN_W'(forward_watch) - OPEN_W'(ddr_done);
        ddr_open     <= ddr_open + OPEN_W'(request_watch) - OPEN_W'(ddr_done);
      end
    end

    // Marked request
    logic              marked;
    logic              granted;
    logic              local_answer;
    logic              ddr_answered;
    logic              port_answered;
    logic [       2:0] ahead;
    logic [OPEN_W-1:0] ddr_before;
    logic [OPEN_W-1:0] port_before;
    logic              ddr_tag;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        marked        <= 1'b0;
        granted       <= 1'b0;
        local_answer  <= 1'b0;
        ddr_answered  <= 1'b0;
        port_answered <= 1'b0;
        ahead         <= '0;
        ddr_before    <= '0;
        port_before   <= '0;
      end else begin
        if (!marked && ch_mark[ch] && accept_watch) begin
          marked      <= 1'b1;
          ahead       <= pending - 3'(ch_grant[ch]);
          port_before <= port_open - OPEN_W'(port_done);
        end

        if (marked && !granted && ch_grant[ch]) begin
          if (ahead == '0) begin
            granted      <= 1'b1;
            local_answer <= ch_grant_local[ch];
            ddr_before   <= forward_open - OPEN_W'(ddr_done);
          end else begin
            ahead <= ahead - 1'b1;
          end
        end

        if (granted && !local_answer && !ddr_answered && ddr_done) begin
          if (ddr_before == '0) begin
            ddr_answered <= 1'b1;
          end else begin
            ddr_before <= ddr_before - 1'b1;
          end
        end

        if (marked && !port_answered && port_done) begin
          if (port_before == '0) begin
            port_answered <= 1'b1;
          end else begin
            port_before <= port_before - 1'b1;
          end
        end
      end
    end

    // The controller answers requests it holds, and tags only the marked one
    assign ddr_tag = granted && !local_answer && !ddr_answered && (ddr_before == '0);

    always_comb begin
      if (rst_n && ddr_watch) begin
        assume (ddr_open != '0);
        assume (ch_ddr_resp[ch] == (ddr_tag ? RESP_EXOKAY : RESP_OKAY));
      end
    end

    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_marked_grant_id :
        assert (!(marked && !granted && ch_grant[ch] && (ahead == '0))
            || (ch_grant_id[ch] == watch_id));
        a_marked_in_place :
        assert (!(marked && !port_answered && port_watch && (port_before == '0))
            || (granted && (ch_port_resp[ch] == (local_answer ? RESP_SLVERR : RESP_EXOKAY))));
        a_nothing_overtakes :
        assert (!(marked && !port_answered && port_watch && (port_before != '0))
            || (ch_port_resp[ch] != RESP_EXOKAY));
      end
    end
  end

endmodule
