// ============================================================================
// ow_issue_wdata.sv : write data generation and AW/W fork
// ============================================================================

module ow_issue_wdata
  import ow_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [        63:0] seed,
    input logic [DQ_LANES-1:0] bg_word,

    // Credit for the AW picker
    input  logic reserve,
    output logic credit,
    output logic idle,

    // Picked write
    input logic                         in_valid,
    input phys_t                        in_phys,
    input background_e                  in_background,
    input logic                         in_invert,
    input logic        [ BIST_ID_W-1:0] in_id,
    input logic        [AXI_ADDR_W-1:0] in_addr,

    // AW and W channels
    output logic                   aw_valid,
    input  logic                   aw_ready,
    output logic [  BIST_ID_W-1:0] aw_id,
    output logic [ AXI_ADDR_W-1:0] aw_addr,
    output logic                   w_valid,
    input  logic                   w_ready,
    output logic [ AXI_DATA_W-1:0] w_data,
    output logic [AXI_CHECK_W-1:0] w_check
);

  // The credit loop from pick to fork is DATAGEN_LATENCY + 3 cycles, so one
  // write a cycle needs that many entries. One more is kept as margin.
  localparam int unsigned DEPTH = DATAGEN_LATENCY + 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAG_W = BIST_ID_W + AXI_ADDR_W;
  localparam int unsigned ENTRY_W = TAG_W + BURST_W;

  typedef struct packed {
    logic [BIST_ID_W-1:0]  id;
    logic [AXI_ADDR_W-1:0] addr;
  } write_tag_t;

  // ==========================================================================
  // Credits
  // ==========================================================================
  // pending counts writes from the pick until the fork takes them, so the
  // generator, which cannot stall, always finds room in the queue.
  logic [COUNT_W-1:0] pending;
  logic [COUNT_W-1:0] pending_next;
  logic               leave;

  always_comb begin
    pending_next = pending;
    if (reserve && !leave) begin
      pending_next = pending + 1'b1;
    end else if (leave && !reserve) begin
      pending_next = pending - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      credit  <= 1'b1;
      idle    <= 1'b1;
    end else begin
      pending <= pending_next;
      credit  <= pending_next < COUNT_W'(DEPTH);
      idle    <= pending_next == '0;
    end
  end

  // ==========================================================================
  // Generator
  // ==========================================================================
  write_tag_t               in_tag;
  logic                     gen_valid;
  logic       [BURST_W-1:0] gen_data;
  write_tag_t               gen_tag;

  assign in_tag.id   = in_id;
  assign in_tag.addr = in_addr;

  ow_datagen #(
      .TAG_W(TAG_W)
  ) u_datagen (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .phys      (in_phys),
      .background(in_background),
      .invert    (in_invert),
      .seed      (seed),
      .bg_word   (bg_word),
      .in_tag    (in_tag),
      .out_valid (gen_valid),
      .out_data  (gen_data),
      .out_tag   (gen_tag)
  );

  // ==========================================================================
  // Queue
  // ==========================================================================
  // The queue is split into slices that move in lockstep, because synthesis
  // refuses a flop array above 4,096 bits and one queue would hold 5,607.
  localparam int unsigned SLICES = 2;
  localparam int unsigned SLICE_W = (ENTRY_W + SLICES - 1) / SLICES;
  localparam int unsigned PADDED_W = SLICE_W * SLICES;

  logic                      queue_in_ready;
  logic                      queue_valid;
  logic                      queue_ready;
  logic       [PADDED_W-1:0] queue_in;
  logic       [  SLICES-1:0] slice_in_ready;
  logic       [  SLICES-1:0] slice_valid;
  // The slice counts are not needed, pending bounds the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ COUNT_W-1:0] slice_count      [SLICES];
  logic       [PADDED_W-1:0] queue_out_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  write_tag_t                head_tag;
  logic       [ BURST_W-1:0] head_burst;

  assign queue_in = PADDED_W'({gen_tag, gen_data});

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    ow_fifo #(
        .WIDTH(SLICE_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (gen_valid),
        .in_ready (slice_in_ready[slice]),
        .in_data  (queue_in[slice*SLICE_W+:SLICE_W]),
        .out_valid(slice_valid[slice]),
        .out_ready(queue_ready),
        .out_data (queue_out_padded[slice*SLICE_W+:SLICE_W]),
        .count    (slice_count[slice])
    );
  end

  assign queue_in_ready         = &slice_in_ready;
  assign queue_valid            = slice_valid[0];
  assign {head_tag, head_burst} = queue_out_padded[ENTRY_W-1:0];
  assign leave                  = queue_valid && queue_ready;

  // ==========================================================================
  // AW/W fork
  // ==========================================================================
  logic [1:0] fork_valid;
  logic [1:0] fork_ready;

  ow_fork #(
      .BRANCHES(2)
  ) u_fork (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_valid),
      .in_ready (queue_ready),
      .out_valid(fork_valid),
      .out_ready(fork_ready)
  );

  assign aw_valid      = fork_valid[0];
  assign w_valid       = fork_valid[1];
  assign fork_ready[0] = aw_ready;
  assign fork_ready[1] = w_ready;
  assign aw_id         = head_tag.id;
  assign aw_addr       = head_tag.addr;

  // Lanes 0 to 63 of each DDR beat go to WDATA, the check lanes to WUSER
  for (genvar beat = 0; beat < DDR_BEATS; beat++) begin : g_beat
    assign w_data[beat*DATA_LANES+:DATA_LANES] = head_burst[beat*DQ_LANES+:DATA_LANES];
    assign w_check[beat*(DQ_LANES-DATA_LANES)+:(DQ_LANES-DATA_LANES)] =
        head_burst[beat*DQ_LANES+DATA_LANES+:(DQ_LANES-DATA_LANES)];
  end

endmodule
