// ============================================================================
// wait_online.sv : mission wait bound with windows and BIST share
// ============================================================================

module formal_wait_online
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned IDS_USED   = 2,
    parameter int unsigned BEATS_USED = 4
) (
    input logic clk,
    input logic rst_n,

    // Registers and run control
    input mode_e                             mode,
    input logic  [  PORTS-1:0][WEIGHT_W-1:0] weight,
    input logic  [SHARE_W-1:0]               share,
    input logic                              run_start,
    input logic                              run_active,
    input logic                              engine_idle,
    input logic  [WINDOWS-1:0]               windows_busy,
    input logic                              soft_reset,

    // Window set and its commit pulse
    input window_t [WINDOWS-1:0] set_next,
    input logic                  commit,

    // BIST requests
    input logic                  bist_ar_valid,
    input logic [ BIST_ID_W-1:0] bist_ar_id,
    input logic [AXI_ADDR_W-1:0] bist_ar_addr,
    input logic                  bist_aw_valid,
    input logic [ BIST_ID_W-1:0] bist_aw_id,
    input logic [AXI_ADDR_W-1:0] bist_aw_addr,
    input logic                  bist_w_valid,

    // Mission ports
    input logic [PORTS-1:0]                   arvalid,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] arid,
    input logic [PORTS-1:0][  AXI_ADDR_W-1:0] araddr,
    input logic [PORTS-1:0][             7:0] arlen,
    input logic [PORTS-1:0]                   awvalid,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] awid,
    input logic [PORTS-1:0][  AXI_ADDR_W-1:0] awaddr,
    input logic [PORTS-1:0][             7:0] awlen,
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
  localparam int unsigned RANK_LSB = 29;
  localparam int unsigned ROW_LSB = 12;
  localparam int unsigned ROWS_USED_W = 2;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_COUNT_W = 3;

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

  // ==========================================================================
  // Window set as ow_regs drives it
  // ==========================================================================
  window_t [WINDOWS-1:0] windows_q;
  logic    [WINDOWS-1:0] changed;
  logic    [WINDOWS-1:0] added;

  function automatic logic window_differs(input window_t old_window, input window_t new_window);
    return old_window.valid != new_window.valid || old_window.rank != new_window.rank
        || old_window.row_first != new_window.row_first
        || old_window.row_last != new_window.row_last;
  endfunction

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      changed[w] = windows_q[w].valid && window_differs(windows_q[w], set_next[w]);
      added[w]   = set_next[w].valid && (!windows_q[w].valid || changed[w]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_q <= '0;
    end else if (commit) begin
      windows_q <= set_next;
    end
  end

  // Fixed map: rank from bits [30:29], row from [28:12]
  function automatic map_t fixed_map();
    map_t selects = '0;
    for (int index = 0; index < ROW_W; index++) begin
      selects[PHYS_ROW_LSB+index] = MAP_SEL_W'(ROW_LSB + index);
    end
    for (int index = 0; index < RANK_W; index++) begin
      selects[PHYS_RANK_LSB+index] = MAP_SEL_W'(RANK_LSB + index);
    end
    return selects;
  endfunction

  // Configuration
  assign cfg.mode             = mode;
  assign cfg.seed             = '0;
  assign cfg.bg_word          = '0;
  assign cfg.geometry         = '0;
  assign cfg.ranges           = '0;
  assign cfg.map              = fixed_map();
  assign cfg.diag_index       = '0;
  assign cfg.weight_tm        = weight[PORT_TM];
  assign cfg.weight_cpu       = weight[PORT_CPU];
  assign cfg.share            = share;
  assign cfg.lane_threshold   = '0;
  assign cfg.row_threshold    = '0;
  assign cfg.col_threshold    = '0;
  assign cfg.bitmap_rank      = '0;
  assign cfg.bitmap_row_first = '0;
  assign cfg.windows          = windows_q;
  assign cfg.window_commit    = commit;
  assign cfg.window_changed   = changed;
  assign cfg.window_new       = added;

  assign run.run_start        = run_start;
  assign run.run_active       = run_active;
  assign run.issue_idle       = 1'b1;
  assign run.cmp_busy         = 1'b0;
  assign run.fmap_busy        = 1'b0;
  assign run.halt             = 1'b0;
  assign run.engine_idle      = engine_idle;
  assign run.windows_busy     = windows_busy;
  assign ctl.soft_reset       = soft_reset;

  // BIST port
  assign bist.ar_valid = bist_ar_valid;
  assign bist.ar_id    = bist_ar_id;
  assign bist.ar_addr  = bist_ar_addr;
  assign bist.aw_valid = bist_aw_valid;
  assign bist.aw_id    = bist_aw_id;
  assign bist.aw_addr  = bist_aw_addr;
  assign bist.w_valid  = bist_w_valid;
  assign bist.w_data   = '0;
  assign bist.w_check  = '0;
  assign bist.r_ready  = 1'b1;
  assign bist.b_ready  = 1'b1;

  // Mission ports, data abstracted away
  assign tm.arvalid    = arvalid[PORT_TM];
  assign tm.arid       = arid[PORT_TM];
  assign tm.araddr     = araddr[PORT_TM];
  assign tm.arlen      = arlen[PORT_TM];
  assign tm.arsize     = SIZE_BEAT;
  assign tm.arburst    = BURST_INCR;
  assign tm.arlock     = 1'b0;
  assign tm.arcache    = '0;
  assign tm.arprot     = '0;
  assign tm.arqos      = '0;
  assign tm.aruser     = 1'b0;
  assign tm.awvalid    = awvalid[PORT_TM];
  assign tm.awid       = awid[PORT_TM];
  assign tm.awaddr     = awaddr[PORT_TM];
  assign tm.awlen      = awlen[PORT_TM];
  assign tm.awsize     = SIZE_BEAT;
  assign tm.awburst    = BURST_INCR;
  assign tm.awlock     = 1'b0;
  assign tm.awcache    = '0;
  assign tm.awprot     = '0;
  assign tm.awqos      = '0;
  assign tm.awuser     = 1'b0;
  assign tm.wvalid     = wvalid[PORT_TM];
  assign tm.wdata      = '0;
  assign tm.wstrb      = '1;
  assign tm.wlast      = wlast[PORT_TM];
  assign tm.wuser      = '0;
  assign tm.rready     = rready[PORT_TM];
  assign tm.bready     = bready[PORT_TM];

  assign cpu.arvalid   = arvalid[PORT_CPU];
  assign cpu.arid      = arid[PORT_CPU];
  assign cpu.araddr    = araddr[PORT_CPU];
  assign cpu.arlen     = arlen[PORT_CPU];
  assign cpu.arsize    = SIZE_BEAT;
  assign cpu.arburst   = BURST_INCR;
  assign cpu.arlock    = 1'b0;
  assign cpu.arcache   = '0;
  assign cpu.arprot    = '0;
  assign cpu.arqos     = '0;
  assign cpu.aruser    = 1'b0;
  assign cpu.awvalid   = awvalid[PORT_CPU];
  assign cpu.awid      = awid[PORT_CPU];
  assign cpu.awaddr    = awaddr[PORT_CPU];
  assign cpu.awlen     = awlen[PORT_CPU];
  assign cpu.awsize    = SIZE_BEAT;
  assign cpu.awburst   = BURST_INCR;
  assign cpu.awlock    = 1'b0;
  assign cpu.awcache   = '0;
  assign cpu.awprot    = '0;
  assign cpu.awqos     = '0;
  assign cpu.awuser    = 1'b0;
  assign cpu.wvalid    = wvalid[PORT_CPU];
  assign cpu.wdata     = '0;
  assign cpu.wstrb     = '1;
  assign cpu.wlast     = wlast[PORT_CPU];
  assign cpu.wuser     = '0;
  assign cpu.rready    = rready[PORT_CPU];
  assign cpu.bready    = bready[PORT_CPU];

  // Controller
  assign ddr.arready   = ddr_arready;
  assign ddr.awready   = ddr_awready;
  assign ddr.wready    = ddr_wready;
  assign ddr.rvalid    = ddr_rvalid;
  assign ddr.rid       = ddr_rid;
  assign ddr.rdata     = '0;
  assign ddr.rresp     = ddr_rresp;
  assign ddr.rlast     = ddr_rlast;
  assign ddr.ruser     = '0;
  assign ddr.bvalid    = ddr_bvalid;
  assign ddr.bid       = ddr_bid;
  assign ddr.bresp     = ddr_bresp;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Mode, weights and share are register values held for the whole run.
  // ow_regs announces a set only with no drain, no hold on a window it
  // changes and no pulse in the cycle before.
  logic                              started = 1'b0;
  logic                              commit_q;
  mode_e                             mode_q;
  logic  [  PORTS-1:0][WEIGHT_W-1:0] weight_q;
  logic  [SHARE_W-1:0]               share_q;

  always_ff @(posedge clk) begin
    started  <= 1'b1;
    mode_q   <= mode;
    weight_q <= weight;
    share_q  <= share;
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit;
    end
  end

  // APB pace of window changes
  // A set that differs from the one before needs a shadow write and a commit
  // write, two APB transfers of at least two cycles each. At most two sets
  // wait in ow_regs (pending and next pending), so the budget banks two sets
  // at most. Without this limit a set could change the windows every second
  // cycle, which no register write sequence can do.
  localparam int unsigned APB_SET_COST = 4;
  localparam int unsigned APB_BUDGET_MAX = 2 * APB_SET_COST;

  logic [3:0] apb_budget;
  logic [3:0] apb_spent;

  assign apb_spent = (commit && ((changed | added) != '0)) ? 4'(APB_SET_COST) : 4'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_budget <= '0;
    end else if (apb_budget - apb_spent + 4'd1 > 4'(APB_BUDGET_MAX)) begin
      apb_budget <= 4'(APB_BUDGET_MAX);
    end else begin
      apb_budget <= apb_budget - apb_spent + 4'd1;
    end
  end

  always_comb begin
    assume (mode != mode_e'(2'd3));
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (mode == mode_q);
      assume (weight == weight_q);
      assume (share == share_q);
    end
    if (commit) begin
      assume (rst_n && !commit_q && !ctl.drain_busy);
      assume ((changed & ctl.windows_closed) == '0);
    end
    if (commit && ((changed | added) != '0)) begin
      assume (apb_budget >= APB_SET_COST);
    end
  end

  // Addresses use two rows of each rank, which is enough for every hit and
  // miss of a window. Bits below the row are zero, because they only place
  // the fragments.
  function automatic logic address_used(input logic [AXI_ADDR_W-1:0] addr);
    return (addr[AXI_ADDR_W-1:RANK_LSB+RANK_W] == '0)
        && (addr[RANK_LSB-1:ROW_LSB+ROWS_USED_W] == '0) && (addr[ROW_LSB-1:0] == '0);
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_env
    always_comb begin
      assume ((weight[p] >= WEIGHT_W'(1)) && (weight[p] <= WEIGHT_W'(4)));
      assume ((arid[p] < MISSION_ID_W'(IDS_USED)) && (awid[p] < MISSION_ID_W'(IDS_USED)));
      assume ((arlen[p] < 8'(BEATS_USED)) && (awlen[p] < 8'(BEATS_USED)));
      assume (address_used(araddr[p]) && address_used(awaddr[p]));
    end
  end

  // Controller IDs stay small too, strays of every source included
  always_comb begin
    assume ((bist_ar_id < BIST_ID_W'(IDS_USED)) && (bist_aw_id < BIST_ID_W'(IDS_USED)));
    assume (address_used(bist_ar_addr) && address_used(bist_aw_addr));
    assume (ddr_rid[LOCAL_ID_W-1:0] < LOCAL_ID_W'(IDS_USED));
    assume (ddr_bid[LOCAL_ID_W-1:0] < LOCAL_ID_W'(IDS_USED));
  end

  // ==========================================================================
  // Bursts and their fragments
  // ==========================================================================
  // Each channel of a port keeps the beat counts of its accepted bursts in
  // order. A grant takes a fragment of at most two beats from the oldest
  // burst, and the burst stays pending until its last beat is granted.
  logic [PORTS-1:0] port_arready;
  logic [PORTS-1:0] port_awready;
  logic [PORTS-1:0] port_wready;
  logic             refuse_all;

  assign port_arready = {cpu.arready, tm.arready};
  assign port_awready = {cpu.awready, tm.awready};
  assign port_wready  = {cpu.wready, tm.wready};
  assign refuse_all   = mode == MODE_OFFLINE;

  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    logic         [          1:0]                   accept;
    logic         [          1:0][BEAT_COUNT_W-1:0] accept_beats;
    logic         [          1:0]                   grant;
    mission_req_t [          1:0]                   head;
    logic         [BALANCE_W-1:0]                   w_balance;
    logic                                           w_take;
    logic                                           ar_counted;
    logic                                           aw_counted;
    logic                                           ar_waits;
    logic                                           aw_waits;
    logic         [          3:0]                   ar_wait;
    logic         [          3:0]                   aw_wait;

    assign accept[0]       = arvalid[p] && port_arready[p];
    assign accept[1]       = awvalid[p] && port_awready[p];
    assign accept_beats[0] = BEAT_COUNT_W'(arlen[p]) + 1'b1;
    assign accept_beats[1] = BEAT_COUNT_W'(awlen[p]) + 1'b1;
    assign grant[0]        = u_share.ar_grant[p];
    assign grant[1]        = u_share.aw_grant[p];
    assign head[0]         = u_share.ar_head[p];
    assign head[1]         = u_share.aw_head[p];

    for (genvar c = 0; c < 2; c++) begin : g_channel
      logic [ QUEUE_DEPTH-1:0][BEAT_COUNT_W-1:0] beats;
      logic [BEAT_COUNT_W-1:0]                   granted;
      logic [             2:0]                   pending;
      logic [BEAT_COUNT_W-1:0]                   oldest_left;
      logic [BEAT_COUNT_W-1:0]                   fragment_beats;
      logic                                      last_grant;

      assign oldest_left = beats[0] - granted;
      assign fragment_beats = (oldest_left > BEAT_COUNT_W'(FRAGMENT_BEATS))
          ? BEAT_COUNT_W'(FRAGMENT_BEATS) : oldest_left;
      assign last_grant = grant[c] && (fragment_beats == oldest_left);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          beats   <= '0;
          pending <= '0;
          granted <= '0;
        end else begin
          if (last_grant) begin
            for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
              beats[i] <= beats[i+1];
            end
            beats[QUEUE_DEPTH-1] <= '0;
            granted <= '0;
            if (accept[c]) begin
              beats[pending-1] <= accept_beats[c];
            end
          end else begin
            if (grant[c]) begin
              granted <= granted + fragment_beats;
            end
            if (accept[c]) begin
              beats[pending] <= accept_beats[c];
            end
          end
          pending <= pending + 3'(accept[c]) - 3'(last_grant);
        end
      end

      always_ff @(posedge clk) begin
        if (started && rst_n) begin
          a_queue_room : assert (pending <= 3'(QUEUE_DEPTH));
          a_grant_pending : assert (!grant[c] || (pending != '0));
          a_fragment : assert (!grant[c]
              || ((8'(head[c].len) + 8'd1) == 8'(fragment_beats)));
        end
      end
    end

    // W beats at the port less the beats of the granted AW fragments
    assign w_take = wvalid[p] && port_wready[p];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w_balance <= '0;
      end else begin
        w_balance <= w_balance + BALANCE_W'(w_take)
            - (grant[1] ? BALANCE_W'(g_channel[1].fragment_beats) : '0);
      end
    end

    // ========================================================================
    // Wait counters
    // ========================================================================
    // A fragment waits from the cycle it is the head of its port, a write
    // fragment only once its first W beat is in the port as well. A refused
    // head counts every cycle in which the local responder has room, a
    // forwarded one the cycles with the controller ready and, for AW,
    // write-order room. The ID limit of 63 fragments cannot be reached within
    // the depth of the proof, so no cycle is left out for it.
    assign ar_waits = (g_channel[0].pending != '0) && u_share.ar_valid[p];
    assign aw_waits = (g_channel[1].pending != '0) && u_share.aw_present[p]
        && !w_balance[BALANCE_W-1] && (w_balance != '0);
    assign ar_counted = (refuse_all || u_share.ar_refuse[p]) ? u_share.r_local_room[p]
        : ddr_arready;
    assign aw_counted = (refuse_all || u_share.aw_refuse[p]) ? u_share.b_local_room[p]
        : (ddr_awready && u_share.worder_room);

    always_ff @(posedge clk) begin
      if (!rst_n || !ar_waits || grant[0]) begin
        ar_wait <= '0;
      end else if (ar_counted) begin
        ar_wait <= ar_wait + 1'b1;
      end
      if (!rst_n || !aw_waits || grant[1]) begin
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

  // ==========================================================================
  // Reach
  // ==========================================================================
  // Online BIST grants while a mission head waits, into an active and into a
  // held window, and a request stopped as outside
  logic mission_waiting;
  logic online;

  assign online = !refuse_all;
  assign mission_waiting = (g_wait[0].ar_wait != '0) || (g_wait[0].aw_wait != '0)
      || (g_wait[1].ar_wait != '0) || (g_wait[1].aw_wait != '0);

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_bist_ar_waiting : cover (online && u_share.bist_ar_grant && mission_waiting);
      c_bist_aw_waiting : cover (online && u_share.bist_aw_grant && mission_waiting);
      c_bist_held : cover (online && (u_share.bist_ar_grant || u_share.bist_aw_grant)
          && (ctl.windows_closed != '0));
      c_outside : cover (online && ctl.ev_outside && mission_waiting);
      c_wait_high : cover (online && (g_wait[0].ar_wait >= 4'd8) && (ctl.windows_closed != '0));
    end
  end

endmodule
