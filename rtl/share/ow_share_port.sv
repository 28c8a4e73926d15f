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
    output logic [       CREDIT_W-1:0] w_credit,
    output logic [DISPOSE_COUNT_W-1:0] dispose_count
);

  // ==========================================================================
  // Input stages
  // ==========================================================================
  mission_req_t ar_in;
  mission_req_t aw_in;
  mission_w_t   w_in;
  logic         ar_in_ready;
  logic         aw_in_ready;
  logic         w_in_ready;
  logic         aw_stage_valid;
  logic         w_stage_valid;
  logic         w_stage_ready;
  mission_w_t   w_stage;

  assign ar_in = '{
          id: axi.arid,
          addr: axi.araddr,
          len: axi.arlen,
          size: axi.arsize,
          burst: axi.arburst,
          lock: axi.arlock,
          cache: axi.arcache,
          prot: axi.arprot,
          qos: axi.arqos
      };

  assign aw_in = '{
          id: axi.awid,
          addr: axi.awaddr,
          len: axi.awlen,
          size: axi.awsize,
          burst: axi.awburst,
          lock: axi.awlock,
          cache: axi.awcache,
          prot: axi.awprot,
          qos: axi.awqos
      };

  assign w_in = '{data: axi.wdata, strb: axi.wstrb, last: axi.wlast};

  ow_eb #(
      .WIDTH($bits(mission_req_t))
  ) u_ar_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.arvalid && rst_n),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_valid),
      .out_ready(ar_grant),
      .out_data (ar_head)
  );

  ow_eb #(
      .WIDTH($bits(mission_req_t))
  ) u_aw_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.awvalid && rst_n),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_stage_valid),
      .out_ready(aw_grant),
      .out_data (aw_head)
  );

  ow_eb #(
      .WIDTH($bits(mission_w_t))
  ) u_w_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi.wvalid && rst_n),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_stage_valid),
      .out_ready(w_stage_ready),
      .out_data (w_stage)
  );

  assign axi.arready = ar_in_ready && rst_n;
  assign axi.awready = aw_in_ready && rst_n;
  assign axi.wready  = w_in_ready && rst_n;

  // ==========================================================================
  // First W beats ahead of their AW
  // ==========================================================================
  // A write joins AW arbitration only once its first W beat has entered the
  // port, so a master that holds back W never blocks the write-order queue.
  logic w_take_in;
  logic w_next_first;
  logic credit_up;

  assign w_take_in = axi.wvalid && w_in_ready && rst_n;
  assign credit_up = w_take_in && w_next_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_next_first <= 1'b1;
      w_credit     <= '0;
    end else begin
      if (w_take_in) begin
        w_next_first <= axi.wlast;
      end
      w_credit <= w_credit + CREDIT_W'(credit_up) - CREDIT_W'(aw_grant);
    end
  end

  // ==========================================================================
  // W disposition in AW order
  // ==========================================================================
  logic     dispose_room;
  logic     dispose_valid;
  logic     dispose_pop;
  dispose_t dispose_head;
  logic     w_stage_take;

  ow_fifo #(
      .WIDTH($bits(dispose_t)),
      .DEPTH(DISPOSE_DEPTH)
  ) u_dispose (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_grant),
      .in_ready (dispose_room),
      .in_data  (aw_dispose),
      .out_valid(dispose_valid),
      .out_ready(dispose_pop),
      .out_data (dispose_head),
      .count    (dispose_count)
  );

  assign aw_present = aw_stage_valid;
  assign aw_valid = aw_stage_valid && (w_credit != '0) && dispose_room;

  assign w_valid = w_stage_valid && dispose_valid && !dispose_head.local_answer;
  assign w_beat = w_stage;

  always_comb begin
    if (dispose_valid && dispose_head.local_answer) begin
      w_stage_ready = 1'b1;
    end else begin
      w_stage_ready = dispose_valid && w_ready;
    end
  end

  assign w_stage_take = w_stage_valid && w_stage_ready;
  assign dispose_pop  = w_stage_take && w_stage.last;
  assign local_w_done = dispose_pop && dispose_head.local_answer;
  assign local_w_slot = dispose_head.slot;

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
