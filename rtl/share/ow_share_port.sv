// ============================================================================
// ow_share_port.sv : mission port input and output stages
// ============================================================================

module ow_share_port
  import ow_pkg::*;
  import ow_share_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          ow_axi_if.slave axi,

    // Request heads
    output logic         ar_valid,
    output mission_req_t ar_head,
    input  logic         ar_grant,
    output logic         aw_present,
    output logic         aw_valid,
    output mission_req_t aw_head,
    input  logic         aw_grant,
    input  dispose_t     aw_dispose,

    // Initiator holds back W that the port waits for
    output logic w_withheld,
    output logic w_due_withheld,

    // Forwarded W beats
    output logic       w_valid,
    input  logic       w_ready,
    output mission_w_t w_beat,

    // W of a locally answered write fully taken
    output logic                    local_w_done,
    output logic [LOCAL_SLOT_W-1:0] local_w_slot,

    // Responses
    input  logic       r_valid,
    output logic       r_ready,
    input  mission_r_t r_beat,
    input  logic       b_valid,
    output logic       b_ready,
    input  mission_b_t b_beat,

    // Checker view
    output logic                       w_taken,
    output logic [       CREDIT_W-1:0] w_credit,
    output logic [DISPOSE_COUNT_W-1:0] dispose_count
);

  // ==========================================================================
  // Input stages
  // ==========================================================================
  localparam int unsigned CHANNELS = 2;
  localparam int unsigned CHANNEL_AR = 0;
  localparam int unsigned CHANNEL_AW = 1;

  mission_req_t [CHANNELS-1:0] burst_in;
  logic         [CHANNELS-1:0] burst_in_valid;
  logic         [CHANNELS-1:0] burst_in_ready;
  logic         [CHANNELS-1:0] burst_valid;
  logic         [CHANNELS-1:0] burst_pop;
  mission_req_t [CHANNELS-1:0] burst;
  mission_w_t                  w_in;
  logic                        w_in_ready;
  logic                        w_buffer_valid;
  logic                        w_buffer_ready;
  mission_w_t                  w_buffer;
  logic                        w_stage_valid;
  logic                        w_stage_ready;
  mission_w_t                  w_stage;

  assign burst_in[CHANNEL_AR] = '{
          id: axi.arid,
          addr: axi.araddr,
          len: axi.arlen,
          size: axi.arsize,
          burst: axi.arburst,
          lock: axi.arlock,
          cache: axi.arcache,
          prot: axi.arprot,
          qos: axi.arqos,
          last_fragment: 1'b0
      };

  assign burst_in[CHANNEL_AW] = '{
          id: axi.awid,
          addr: axi.awaddr,
          len: axi.awlen,
          size: axi.awsize,
          burst: axi.awburst,
          lock: axi.awlock,
          cache: axi.awcache,
          prot: axi.awprot,
          qos: axi.awqos,
          last_fragment: 1'b0
      };

  assign burst_in_valid[CHANNEL_AR] = axi.arvalid && rst_n;
  assign burst_in_valid[CHANNEL_AW] = axi.awvalid && rst_n;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_burst_stage
    ow_eb #(
        .WIDTH($bits(mission_req_t))
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (burst_in_valid[c]),
        .in_ready (burst_in_ready[c]),
        .in_data  (burst_in[c]),
        .out_valid(burst_valid[c]),
        .out_ready(burst_pop[c]),
        .out_data (burst[c])
    );
  end

  assign w_in = '{data: axi.wdata, strb: axi.wstrb, last: axi.wlast};

  ow_eb #(
      .WIDTH($bits(mission_w_t))
  ) u_w_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.wvalid && rst_n),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_buffer_valid),
      .out_ready(w_buffer_ready),
      .out_data (w_buffer)
  );

  // One more W register ahead of the disposition. A fragment's grant is
  // seen by the disposition queue two cycles after its first beat enters,
  // and this register lets that beat arrive then, so the beats of one port
  // stream without a bubble at each fragment.
  assign w_buffer_ready = !w_stage_valid || w_stage_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_stage_valid <= 1'b0;
    end else if (w_buffer_ready) begin
      w_stage_valid <= w_buffer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w_buffer_ready && w_buffer_valid) begin
      w_stage <= w_buffer;
    end
  end

  assign axi.arready = burst_in_ready[CHANNEL_AR] && rst_n;
  assign axi.awready = burst_in_ready[CHANNEL_AW] && rst_n;
  assign axi.wready  = w_in_ready && rst_n;

  // ==========================================================================
  // Fragment heads
  // ==========================================================================
  // The head is a register loaded from the burst stage, so the arbiters and
  // the firewall decode see flop outputs. The next fragment is computed from
  // the head and loaded on its grant, one fragment a cycle.
  localparam logic [7:0] FRAGMENT_LEN = 8'(FRAGMENT_BEATS - 1);
  localparam logic [7:0] FRAGMENT_BEATS_LEN = 8'(FRAGMENT_BEATS);

  logic         [CHANNELS-1:0]      head_valid;
  mission_req_t [CHANNELS-1:0]      head;
  logic         [CHANNELS-1:0][7:0] head_rest;
  logic         [CHANNELS-1:0]      head_grant;

  assign head_grant[CHANNEL_AR] = ar_grant;
  assign head_grant[CHANNEL_AW] = aw_grant;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_fragment
    logic                             split;
    logic                             advance;
    mission_req_t                     first;
    logic         [              7:0] first_rest;
    mission_req_t                     next;
    logic         [              7:0] next_rest;
    logic         [PAGE_OFFSET_W-1:0] beat_mask;
    logic         [PAGE_OFFSET_W-1:0] next_offset;

    assign burst_pop[c] = !head_valid[c] || (head_grant[c] && head[c].last_fragment);
    assign advance = head_grant[c] && !head[c].last_fragment;

    // First fragment of a burst
    assign split = (burst[c].burst == BURST_INCR) && !burst[c].lock
        && (burst[c].len >= FRAGMENT_BEATS_LEN);

    always_comb begin
      first               = burst[c];
      first.len           = split ? FRAGMENT_LEN : burst[c].len;
      first.last_fragment = !split;
      first_rest          = split ? (burst[c].len - FRAGMENT_LEN) : 8'd0;
    end

    // Following fragment, from the aligned address, inside its 4 KB page
    assign beat_mask = (PAGE_OFFSET_W'(1) << head[c].size) - 1'b1;
    assign next_offset = (head[c].addr[PAGE_OFFSET_W-1:0] & ~beat_mask)
        + (PAGE_OFFSET_W'(FRAGMENT_BEATS) << head[c].size);

    always_comb begin
      next = head[c];
      next.addr[PAGE_OFFSET_W-1:0] = next_offset;
      next.len = (head_rest[c] > FRAGMENT_BEATS_LEN) ? FRAGMENT_LEN : (head_rest[c] - 1'b1);
      next.last_fragment = head_rest[c] <= FRAGMENT_BEATS_LEN;
      next_rest = (head_rest[c] > FRAGMENT_BEATS_LEN) ? (head_rest[c] - FRAGMENT_BEATS_LEN) : 8'd0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_valid[c] <= 1'b0;
        head[c]       <= '0;
        head_rest[c]  <= '0;
      end else if (burst_pop[c]) begin
        head_valid[c] <= burst_valid[c];
        head[c]       <= first;
        head_rest[c]  <= first_rest;
      end else if (advance) begin
        head[c]      <= next;
        head_rest[c] <= next_rest;
      end
    end
  end

  assign ar_valid   = head_valid[CHANNEL_AR];
  assign ar_head    = head[CHANNEL_AR];
  assign aw_present = head_valid[CHANNEL_AW];
  assign aw_head    = head[CHANNEL_AW];

  // ==========================================================================
  // W beat balance
  // ==========================================================================
  // Beats that entered the port less the beats claimed by granted AW
  // fragments. A fragment joins arbitration once its first beat is in, so a
  // master that holds back W never blocks the write-order queue. The value
  // stays within [-255, 3] because unclaimed beats wait in the three W
  // registers.
  logic                 w_take_in;
  logic [BALANCE_W-1:0] balance;
  logic [BALANCE_W-1:0] balance_in;
  logic [BALANCE_W-1:0] balance_claimed;
  logic                 balance_positive;

  assign w_take_in       = axi.wvalid && w_in_ready && rst_n;
  assign balance_in      = balance + BALANCE_W'(w_take_in);
  assign balance_claimed = balance_in - BALANCE_W'(aw_head.len) - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      balance <= '0;
    end else if (aw_grant) begin
      balance <= balance_claimed;
    end else begin
      balance <= balance_in;
    end
  end

  assign balance_positive = !balance[BALANCE_W-1] && (balance != '0);
  assign w_credit         = balance_positive ? CREDIT_W'(balance) : '0;

  // No unclaimed beat in the port and none offered
  assign w_withheld       = axi.wready && !axi.wvalid && !balance_positive;

  // ==========================================================================
  // W disposition in AW order
  // ==========================================================================
  typedef struct packed {
    dispose_t   dispose;
    logic [7:0] len;
  } fragment_dispose_t;

  fragment_dispose_t       dispose_in;
  logic                    dispose_room;
  logic                    dispose_valid;
  logic                    dispose_pop;
  fragment_dispose_t       dispose_head;
  logic                    w_stage_take;
  logic              [7:0] w_beat_index;
  logic                    w_fragment_last;

  assign dispose_in = '{dispose: aw_dispose, len: aw_head.len};

  ow_fifo #(
      .WIDTH($bits(fragment_dispose_t)),
      .DEPTH(DISPOSE_DEPTH)
  ) u_dispose (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_grant),
      .in_ready (dispose_room),
      .in_data  (dispose_in),
      .out_valid(dispose_valid),
      .out_ready(dispose_pop),
      .out_data (dispose_head),
      .count    (dispose_count)
  );

  assign aw_valid = aw_present && balance_positive && dispose_room;

  // Oldest granted fragment without a beat in the port and none offered
  assign w_due_withheld = axi.wready && !axi.wvalid && dispose_valid
      && !w_buffer_valid && !w_stage_valid;

  assign w_valid  = w_stage_valid && dispose_valid && !dispose_head.dispose.local_answer;
  assign w_beat   = '{data: w_stage.data, strb: w_stage.strb, last: w_fragment_last};

  always_comb begin
    if (dispose_valid && dispose_head.dispose.local_answer) begin
      w_stage_ready = 1'b1;
    end else begin
      w_stage_ready = dispose_valid && w_ready;
    end
  end

  // Beat within the fragment
  assign w_fragment_last = w_beat_index == dispose_head.len;
  assign w_stage_take    = w_stage_valid && w_stage_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_index <= '0;
    end else if (w_stage_take) begin
      w_beat_index <= w_fragment_last ? 8'd0 : (w_beat_index + 1'b1);
    end
  end

  assign w_taken      = w_stage_take;
  assign dispose_pop  = w_stage_take && w_fragment_last;
  assign local_w_done = dispose_pop && dispose_head.dispose.local_answer;
  assign local_w_slot = dispose_head.dispose.slot;

  // ==========================================================================
  // Output stages
  // ==========================================================================
  logic       r_out_valid;
  mission_r_t r_out;
  logic       b_out_valid;
  mission_b_t b_out;

  ow_eb #(
      .WIDTH($bits(mission_r_t))
  ) u_r_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_valid),
      .in_ready (r_ready),
      .in_data  (r_beat),
      .out_valid(r_out_valid),
      .out_ready(axi.rready),
      .out_data (r_out)
  );

  ow_eb #(
      .WIDTH($bits(mission_b_t))
  ) u_b_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_valid),
      .in_ready (b_ready),
      .in_data  (b_beat),
      .out_valid(b_out_valid),
      .out_ready(axi.bready),
      .out_data (b_out)
  );

  assign axi.rvalid = r_out_valid && rst_n;
  assign axi.rid    = r_out.id;
  assign axi.rdata  = r_out.data;
  assign axi.rresp  = r_out.resp;
  assign axi.rlast  = r_out.last;
  assign axi.ruser  = '0;

  assign axi.bvalid = b_out_valid && rst_n;
  assign axi.bid    = b_out.id;
  assign axi.bresp  = b_out.resp;

endmodule
