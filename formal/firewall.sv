// ============================================================================
// firewall.sv : window firewall and BIST set of ow_share
// ============================================================================

module formal_firewall
  import ow_pkg::*;
  import ow_share_pkg::*;
#(
    parameter int unsigned IDS_USED = MISSION_IDS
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

    // Port, channel and ID watched for the drain
    input logic                    watch_port,
    input logic                    watch_write,
    input logic [MISSION_ID_W-1:0] watch_id,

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
    input logic [PORTS-1:0][             2:0] arsize,
    input logic [PORTS-1:0][             1:0] arburst,
    input logic [PORTS-1:0]                   arlock,
    input logic [PORTS-1:0]                   awvalid,
    input logic [PORTS-1:0][MISSION_ID_W-1:0] awid,
    input logic [PORTS-1:0][  AXI_ADDR_W-1:0] awaddr,
    input logic [PORTS-1:0][             7:0] awlen,
    input logic [PORTS-1:0][             2:0] awsize,
    input logic [PORTS-1:0][             1:0] awburst,
    input logic [PORTS-1:0]                   awlock,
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

  localparam int unsigned RANK_LSB = 29;
  localparam int unsigned ROW_LSB = 12;
  localparam logic [11:0] BUCKET_ONE = 12'h100;
  localparam logic [11:0] BUCKET_MAX = 12'h800;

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
  // The pulse comes in the cycle before the new set and carries the masks of
  // changed and new windows, computed against the set still in force.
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
  assign tm.arsize     = arsize[PORT_TM];
  assign tm.arburst    = arburst[PORT_TM];
  assign tm.arlock     = arlock[PORT_TM];
  assign tm.arcache    = '0;
  assign tm.arprot     = '0;
  assign tm.arqos      = '0;
  assign tm.aruser     = 1'b0;
  assign tm.awvalid    = awvalid[PORT_TM];
  assign tm.awid       = awid[PORT_TM];
  assign tm.awaddr     = awaddr[PORT_TM];
  assign tm.awlen      = awlen[PORT_TM];
  assign tm.awsize     = awsize[PORT_TM];
  assign tm.awburst    = awburst[PORT_TM];
  assign tm.awlock     = awlock[PORT_TM];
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
  assign cpu.arsize    = arsize[PORT_CPU];
  assign cpu.arburst   = arburst[PORT_CPU];
  assign cpu.arlock    = arlock[PORT_CPU];
  assign cpu.arcache   = '0;
  assign cpu.arprot    = '0;
  assign cpu.arqos     = '0;
  assign cpu.aruser    = 1'b0;
  assign cpu.awvalid   = awvalid[PORT_CPU];
  assign cpu.awid      = awid[PORT_CPU];
  assign cpu.awaddr    = awaddr[PORT_CPU];
  assign cpu.awlen     = awlen[PORT_CPU];
  assign cpu.awsize    = awsize[PORT_CPU];
  assign cpu.awburst   = awburst[PORT_CPU];
  assign cpu.awlock    = awlock[PORT_CPU];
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
  // ow_regs announces a set only with no drain, no hold on a window it
  // changes and no pulse in the cycle before. It does so a cycle ahead of
  // the pulse, when drain and holds were at least as large, so these
  // assumptions admit every pulse that ow_regs gives.
  logic started = 1'b0;
  logic commit_q;
  logic bist_ar_wait;
  logic bist_aw_wait;
  logic [AXI_ADDR_W-1:0] bist_ar_addr_q;
  logic [AXI_ADDR_W-1:0] bist_aw_addr_q;
  logic [BIST_ID_W-1:0] bist_ar_id_q;
  logic [BIST_ID_W-1:0] bist_aw_id_q;

  always_ff @(posedge clk) begin
    started        <= 1'b1;
    bist_ar_wait   <= rst_n && bist_ar_valid && !bist.ar_ready;
    bist_aw_wait   <= rst_n && bist_aw_valid && !bist.aw_ready;
    bist_ar_addr_q <= bist_ar_addr;
    bist_aw_addr_q <= bist_aw_addr;
    bist_ar_id_q   <= bist_ar_id;
    bist_aw_id_q   <= bist_aw_id;
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit;
    end
  end

  logic                    watch_port_q;
  logic                    watch_write_q;
  logic [MISSION_ID_W-1:0] watch_id_q;

  always_ff @(posedge clk) begin
    watch_port_q  <= watch_port;
    watch_write_q <= watch_write;
    watch_id_q    <= watch_id;
  end

  always_comb begin
    if (started) begin
      assume ((watch_port == watch_port_q) && (watch_write == watch_write_q)
              && (watch_id == watch_id_q));
    end
  end

  always_comb begin
    assume (mode != mode_e'(2'd3));
    if (!started) begin
      assume (!rst_n);
    end
    if (commit) begin
      assume (rst_n && !commit_q && !ctl.drain_busy);
      assume ((changed & ctl.windows_closed) == '0);
    end
  end

  // A BIST request waits unchanged until taken, as ow_issue presents it
  always_comb begin
    if (bist_ar_wait) begin
      assume (bist_ar_valid && (bist_ar_addr == bist_ar_addr_q) && (bist_ar_id == bist_ar_id_q));
    end
    if (bist_aw_wait) begin
      assume (bist_aw_valid && (bist_aw_addr == bist_aw_addr_q) && (bist_aw_id == bist_aw_id_q));
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_env
    always_comb begin
      assume ((32'(arid[p]) < IDS_USED) && (32'(awid[p]) < IDS_USED));
    end
  end

  // ==========================================================================
  // Closed windows and BIST set
  // ==========================================================================
  // Held slots and draining marks as the interface specification gives them,
  // kept from the pulse and the status outputs of the unit
  logic    [WINDOWS-1:0] held_q;
  window_t [WINDOWS-1:0] held_windows_q;
  logic    [WINDOWS-1:0] draining_q;
  logic    [WINDOWS-1:0] draining;
  logic                  added_q;
  logic    [WINDOWS-1:0] release_hold;
  logic                  bist_idle;
  logic                  reset_quiet;
  logic                  offline;

  // A held slot is released once its window is no longer busy outside a
  // soft reset, or once the whole BIST is idle
  assign bist_idle    = !ctl.bist_outstanding && engine_idle;
  assign reset_quiet  = !soft_reset && !ctl.soft_reset_busy;
  assign release_hold = ({WINDOWS{reset_quiet}} & ~windows_busy) | {WINDOWS{bist_idle}};
  assign draining     = ctl.drain_busy ? draining_q : '0;
  assign offline      = mode == MODE_OFFLINE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      added_q    <= 1'b0;
      draining_q <= '0;
    end else begin
      added_q <= commit && (added != '0);
      if (commit) begin
        draining_q <= added;
      end
    end
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_held
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[w]         <= 1'b0;
        held_windows_q[w] <= '0;
      end else if (commit && changed[w]) begin
        held_q[w]         <= 1'b1;
        held_windows_q[w] <= windows_q[w];
      end else if (release_hold[w]) begin
        held_q[w] <= 1'b0;
      end
    end
  end

  function automatic logic window_hit(input window_t window, input logic [AXI_ADDR_W-1:0] addr);
    return (addr[RANK_LSB+:RANK_W] == window.rank) && (addr[ROW_LSB+:ROW_W] >= window.row_first)
        && (addr[ROW_LSB+:ROW_W] <= window.row_last);
  endfunction

  function automatic logic in_closed(input logic [AXI_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (windows_q[w].valid && window_hit(windows_q[w], addr)) begin
        hit = 1'b1;
      end
      if (held_q[w] && window_hit(held_windows_q[w], addr)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic in_bist_set(input logic [AXI_ADDR_W-1:0] addr);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (windows_q[w].valid && !draining[w] && window_hit(windows_q[w], addr)) begin
        hit = 1'b1;
      end
      if (held_q[w] && window_hit(held_windows_q[w], addr)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // ==========================================================================
  // Controller stage tags
  // ==========================================================================
  // Each request in the controller stage of a channel carries the address
  // and the firewall verdict of its grant. The tags follow the stage's own
  // slot control, so the check at the controller names the grant's windows.
  typedef struct packed {
    logic                  bad;
    logic [AXI_ADDR_W-1:0] addr;
  } tag_t;

  tag_t     ar_tag_in;
  tag_t     aw_tag_in;
  tag_t     ar_tag_main;
  tag_t     ar_tag_skid;
  tag_t     aw_tag_main;
  tag_t     aw_tag_skid;
  logic     ar_bad;
  logic     aw_bad;
  logic     ar_over;
  logic     aw_over;
  logic     ar_main_free;
  logic     aw_main_free;
  ddr_req_t ar_skid;
  ddr_req_t aw_skid;

  always_comb begin
    ar_bad  = 1'b0;
    aw_bad  = 1'b0;
    ar_over = 1'b0;
    aw_over = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (u_share.ar_local_grant[p] && !offline && !in_closed(u_share.ar_head[p].addr)) begin
        ar_over = 1'b1;
      end
      if (u_share.aw_local_grant[p] && !offline && !in_closed(u_share.aw_head[p].addr)) begin
        aw_over = 1'b1;
      end
      if (u_share.ar_forward_grant[p] && (offline || in_closed(u_share.ar_head[p].addr))) begin
        ar_bad = 1'b1;
      end
      if (u_share.aw_forward_grant[p] && (offline || in_closed(u_share.aw_head[p].addr))) begin
        aw_bad = 1'b1;
      end
    end
  end

  assign ar_tag_in    = '{bad: ar_bad, addr: u_share.u_ar.grant_req.addr};
  assign aw_tag_in    = '{bad: aw_bad, addr: u_share.u_aw.grant_req.addr};
  assign ar_main_free = !u_share.u_ar.u_out_stage.main_valid || ddr_arready;
  assign aw_main_free = !u_share.u_aw.u_out_stage.main_valid || ddr_awready;
  assign ar_skid      = u_share.u_ar.u_out_stage.skid_data;
  assign aw_skid      = u_share.u_aw.u_out_stage.skid_data;

  always_ff @(posedge clk) begin
    if (ar_main_free) begin
      ar_tag_main <= u_share.u_ar.u_out_stage.skid_valid ? ar_tag_skid : ar_tag_in;
    end
    if (!ar_main_free && u_share.u_ar.grant_valid && !u_share.u_ar.u_out_stage.skid_valid) begin
      ar_tag_skid <= ar_tag_in;
    end
    if (aw_main_free) begin
      aw_tag_main <= u_share.u_aw.u_out_stage.skid_valid ? aw_tag_skid : aw_tag_in;
    end
    if (!aw_main_free && u_share.u_aw.grant_valid && !u_share.u_aw.u_out_stage.skid_valid) begin
      aw_tag_skid <= aw_tag_in;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic ar_mission;
  logic aw_mission;
  logic [11:0] bucket_spend;

  assign ar_mission = ddr.arid[DDR_ID_W-1-:SRC_W] != SRC_BIST;
  assign aw_mission = ddr.awid[DDR_ID_W-1-:SRC_W] != SRC_BIST;
  assign bucket_spend = (u_share.bist_ar_grant ? BUCKET_ONE : '0)
      + (u_share.bist_aw_grant ? BUCKET_ONE : '0);

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Firewall at the grant and at the controller
      a_ar_grant : assert (!ar_bad);
      a_aw_grant : assert (!aw_bad);
      a_ar_refused : assert (!ar_over);
      a_aw_refused : assert (!aw_over);
      a_ar_controller :
      assert (!ddr.arvalid
          || ((ddr.araddr == ar_tag_main.addr) && !(ar_mission && ar_tag_main.bad)));
      a_aw_controller :
      assert (!ddr.awvalid
          || ((ddr.awaddr == aw_tag_main.addr) && !(aw_mission && aw_tag_main.bad)));
      a_ar_skid :
      assert (!u_share.u_ar.u_out_stage.skid_valid
          || ((ar_skid.addr == ar_tag_skid.addr) && !ar_tag_skid.bad));
      a_aw_skid :
      assert (!u_share.u_aw.u_out_stage.skid_valid
          || ((aw_skid.addr == aw_tag_skid.addr) && !aw_tag_skid.bad));

      // BIST set at the grant, with the address the grant sends on
      a_bist_ar_inside :
      assert (offline || !u_share.bist_ar_grant || in_bist_set(u_share.u_ar.grant_req.addr));
      a_bist_aw_inside :
      assert (offline || !u_share.bist_aw_grant || in_bist_set(u_share.u_aw.grant_req.addr));

      // Holds, drain and the BIST test that releases a hold
      a_held : assert (ctl.windows_closed == held_q);
      a_drain_start : assert (!added_q || ctl.drain_busy);
      a_draining : assert (u_share.u_online.u_win.draining == draining);
      a_presented : assert (!(bist_ar_valid || bist_aw_valid) || ctl.bist_outstanding);
      a_staged :
      assert (!(u_share.u_online.stage_ar_valid || u_share.u_online.stage_aw_valid)
          || ctl.bist_outstanding);

      // Bucket level and the tokens of the grants
      a_bucket_max : assert (u_share.bucket_level <= BUCKET_MAX);
      a_bucket_grants : assert (offline || (bucket_spend <= u_share.bucket_level));
    end
  end

  for (genvar w = 0; w < WINDOWS; w++) begin : g_held_check
    always_ff @(posedge clk) begin
      if (started && rst_n) begin
        a_held_window : assert (u_share.u_online.u_win.held_windows[w] == held_windows_q[w]);
      end
    end
  end

  // ==========================================================================
  // BIST stage
  // ==========================================================================
  // Every hit that a stage entry keeps names a slot that holds the entry's
  // address, an active window while it is valid or the window of a held
  // slot. This makes a_bist_ar_inside and a_bist_aw_inside inductive.
  typedef logic [2*WINDOWS-1:0] hits_t;

  function automatic logic hits_sound(input hits_t hits, input logic [AXI_ADDR_W-1:0] addr);
    logic sound;
    sound = 1'b1;
    for (int w = 0; w < WINDOWS; w++) begin
      if (hits[w] && windows_q[w].valid && !window_hit(windows_q[w], addr)) begin
        sound = 1'b0;
      end
      if (hits[WINDOWS+w] && !window_hit(held_windows_q[w], addr)) begin
        sound = 1'b0;
      end
    end
    return sound;
  endfunction

  bist_req_t   ar_stage_main;
  bist_req_t   ar_stage_skid;
  bist_write_t aw_stage_main;
  bist_write_t aw_stage_skid;

  assign ar_stage_main = u_share.u_online.u_ar_stage.u_buffer.main_data;
  assign ar_stage_skid = u_share.u_online.u_ar_stage.u_buffer.skid_data;
  assign aw_stage_main = u_share.u_online.u_aw_stage.u_buffer.main_data;
  assign aw_stage_skid = u_share.u_online.u_aw_stage.u_buffer.skid_data;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_ar_stage_main :
      assert (!u_share.u_online.u_ar_stage.u_buffer.main_valid
          || hits_sound(u_share.u_online.u_ar_stage.main_hits, ar_stage_main.addr));
      a_ar_stage_skid :
      assert (!u_share.u_online.u_ar_stage.u_buffer.skid_valid
          || hits_sound(u_share.u_online.u_ar_stage.skid_hits, ar_stage_skid.addr));
      a_aw_stage_main :
      assert (!u_share.u_online.u_aw_stage.u_buffer.main_valid
          || hits_sound(u_share.u_online.u_aw_stage.main_hits, aw_stage_main.req.addr));
      a_aw_stage_skid :
      assert (!u_share.u_online.u_aw_stage.u_buffer.skid_valid
          || hits_sound(u_share.u_online.u_aw_stage.skid_hits, aw_stage_skid.req.addr));
    end
  end

  // ==========================================================================
  // Drain of the watched ID
  // ==========================================================================
  // Responses of one ID complete in order, so the fragments forwarded before
  // a set became active are the first completions after its edge. The count
  // of those still owed must keep the drain open.
  logic                     watch_forward;
  logic                     watch_done;
  logic [OUTSTANDING_W-1:0] watch_open;
  logic [OUTSTANDING_W-1:0] watch_owed;

  always_comb begin
    if (watch_write) begin
      watch_forward = u_share.aw_forward_grant[watch_port]
          && (u_share.aw_head[watch_port].id == watch_id);
      watch_done = u_share.b_ctrl_done[watch_port]
          && (u_share.b_ctrl_done_id[watch_port] == watch_id);
    end else begin
      watch_forward = u_share.ar_forward_grant[watch_port]
          && (u_share.ar_head[watch_port].id == watch_id);
      watch_done = u_share.r_ctrl_done[watch_port]
          && (u_share.r_ctrl_done_id[watch_port] == watch_id);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_open <= '0;
      watch_owed <= '0;
    end else begin
      watch_open <= watch_open + OUTSTANDING_W'(watch_forward) - OUTSTANDING_W'(watch_done);
      if (commit && (added != '0)) begin
        watch_owed <= watch_open + OUTSTANDING_W'(watch_forward) - OUTSTANDING_W'(watch_done);
      end else if (watch_done && (watch_owed != '0)) begin
        watch_owed <= watch_owed - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_drain_owed : assert ((watch_owed == '0) || ctl.drain_busy);
      a_drain_count :
      assert (u_share.u_online.u_win.drain_count[watch_write][watch_port][watch_id] == watch_owed);
      a_watch_open :
      assert ((watch_write ? u_share.aw_outstanding[watch_port][watch_id]
          : u_share.ar_outstanding[watch_port][watch_id]) == watch_open);
    end
  end

endmodule
