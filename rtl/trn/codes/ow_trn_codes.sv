// ============================================================================
// ow_trn_codes.sv : code channel arbiter and code store
// ============================================================================

module ow_trn_codes
  import ow_trn_pkg::*;
  import ow_trn_codes_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ow_trn_cfg_if.unit      cfg,
    ow_trn_code_if.sink     sweep,
    ow_trn_code_if.sink     step,
    ow_trn_code_if.sink     override,
    ow_trn_code_if.source   phy,
    ow_trn_applied_if.codes applied,
    ow_trn_record_if.sink   record,
    ow_trn_access_if.codes  access,
    ow_trn_master_if.codes  master,

    // Override buffer
    input  logic override_buffered,
    output logic override_spacing
);

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  logic               room;
  logic               offer;
  code_t              winner;
  code_source_e       winner_source;
  code_source_e       phy_source;
  logic         [1:0] slot_valid;
  code_t        [1:0] slot_code;
  code_source_e [1:0] slot_source;

  ow_trn_codes_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (offer),
      .in_ready   (room),
      .in_code    (winner),
      .in_source  (winner_source),
      .out_valid  (phy.valid),
      .out_ready  (phy.ready),
      .out_code   (phy.code),
      .out_source (phy_source),
      .slot_valid (slot_valid),
      .slot_code  (slot_code),
      .slot_source(slot_source)
  );

  logic accepted;

  assign accepted = phy.valid && phy.ready;

  // ==========================================================================
  // Lanes held in the buffer
  // ==========================================================================
  // A waiting step stays out of the buffer while a code of its lane from
  // another source is in it, and a sweep code waits until the buffer holds
  // sweep codes only, so a window's first probe follows every earlier step
  // and override to the PHY.
  logic step_lane_held;
  logic other_held;

  always_comb begin
    step_lane_held = 1'b0;
    other_held     = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot_valid[slot] && slot_source[slot] != SOURCE_STEP && same_lane(
              slot_code[slot], step.code
          )) begin
        step_lane_held = 1'b1;
      end
      if (slot_valid[slot] && slot_source[slot] != SOURCE_SWEEP) begin
        other_held = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Dropped steps
  // ==========================================================================
  // A step presented in the cycle after a sweep code or an override of its
  // lane reached the PHY, whether it waited through that transfer or was
  // loaded by the tracker in the same cycle, was computed from the old value
  // and would undo the new one. It is taken and never sent. The tracker sees
  // the other code on the applied monitor in the cycle before, which tells
  // it so.
  logic  other_transfer_q;
  code_t other_code_q;
  logic  step_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      other_transfer_q <= 1'b0;
    end else begin
      other_transfer_q <= accepted && phy_source != SOURCE_STEP;
    end
  end

  always_ff @(posedge clk) begin
    if (accepted) begin
      other_code_q <= phy.code;
    end
  end

  assign step_drop = step.valid && other_transfer_q && same_lane(other_code_q, step.code);

  // ==========================================================================
  // Spacing of read DQS and gate overrides
  // ==========================================================================
  // Such an override reaches the PHY no sooner than OVERRIDE_GAP cycles after
  // the transfer of the previous one, so a lane's read epoch advances at most
  // twice while one of its bursts is in flight. The count is loaded two below
  // the gap, because a code taken in the cycle it runs out is presented one
  // cycle later. The register block offers no such override while the
  // spacing runs, so an offered override is refused only for room or
  // priority.
  localparam int unsigned OVERRIDE_GAP = TAG_DEPTH + CODE_APPLY_CYCLES;
  localparam int unsigned GAP_W = $clog2(OVERRIDE_GAP);
  localparam logic [GAP_W-1:0] GAP_LOAD = GAP_W'(OVERRIDE_GAP - 2);

  logic             override_tracked;
  logic             tracked_done;
  logic             tracked_waiting;
  logic [GAP_W-1:0] gap;

  assign override_tracked = (override.code.kind == CODE_RD_DQS) ||
      (override.code.kind == CODE_GATE);
  assign tracked_done = accepted && phy_source == SOURCE_OVERRIDE &&
      ((phy.code.kind == CODE_RD_DQS) || (phy.code.kind == CODE_GATE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_waiting <= 1'b0;
      gap             <= '0;
    end else begin
      if (override.valid && override.ready && override_tracked) begin
        tracked_waiting <= 1'b1;
      end else if (tracked_done) begin
        tracked_waiting <= 1'b0;
      end
      if (tracked_done) begin
        gap <= GAP_LOAD;
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
    end
  end

  assign override_spacing = tracked_waiting || gap != '0;

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  // Sweep codes first, then tracking steps, then overrides, each waiting for
  // every source above it. The buffer's room is a flop and the slots are
  // flops, so no ready depends on the PHY's ready.
  logic take_sweep;
  logic take_step;
  logic take_override;

  assign take_sweep     = sweep.valid && room && !other_held;
  assign take_step      = step.valid && !sweep.valid && room && !step_lane_held && !step_drop;
  assign take_override  = override.valid && !sweep.valid && !step.valid && room;
  assign offer          = take_sweep || take_step || take_override;

  assign sweep.ready    = room && !other_held;
  assign step.ready     = step_drop || (room && !sweep.valid && !step_lane_held);
  assign override.ready = room && !sweep.valid && !step.valid;

  always_comb begin
    if (sweep.valid) begin
      winner        = sweep.code;
      winner_source = SOURCE_SWEEP;
    end else if (step.valid) begin
      winner        = step.code;
      winner_source = SOURCE_STEP;
    end else begin
      winner        = override.code;
      winner_source = SOURCE_OVERRIDE;
    end
  end

  // ==========================================================================
  // Applied monitor
  // ==========================================================================
  assign applied.valid   = accepted;
  assign applied.code    = phy.code;
  assign applied.source  = phy_source;
  assign applied.waiting = |slot_valid;

  // An override offered before a window's request stays offered while it is
  // refused, so the tracker's window latch waits for it as well
  assign applied.offered      = override.valid && override.code.kind == CODE_WR_DQ;
  assign applied.offered_rank = override.code.rank;

  // ==========================================================================
  // Steps and overrides of the sequencer's rank
  // ==========================================================================
  // A tracking step or an override accepted before START can still be on its
  // way when a step of that rank begins. The sequencer takes its copy of the
  // rank's codes only once no such code waits in the override buffer, at the
  // step input or in the output buffer. Every input of this flag is a flop.
  logic slot_pending;

  always_comb begin
    slot_pending = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (slot_valid[slot] && slot_source[slot] != SOURCE_SWEEP &&
          slot_code[slot].rank == master.rank) begin
        slot_pending = 1'b1;
      end
    end
  end

  assign master.code_pending = slot_pending ||
      (step.valid && step.code.rank == master.rank) ||
      (override_buffered && override.code.rank == master.rank);

  // ==========================================================================
  // Master copy
  // ==========================================================================
  ow_trn_codes_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (accepted),
      .code        (phy.code),
      .read_rank   (access.code_rank),
      .read_kind   (access.code_kind),
      .read_index  (access.code_index),
      .read_value  (access.code_value),
      .rank_select (master.rank),
      .rank_codes  (master.byte_code),
      .rank_deskews(master.deskew)
  );

  // ==========================================================================
  // Edges and fail masks
  // ==========================================================================
  ow_trn_codes_record u_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .record    (record),
      .edge_rank (access.edge_rank),
      .edge_write(access.edge_write),
      .edge_bit  (access.edge_bit),
      .edge_left (access.edge_left),
      .edge_right(access.edge_right),
      .fail_rank (access.fail_rank),
      .fail_step (access.fail_step),
      .fail_bits (access.fail_bits),
      .fail_bytes(access.fail_bytes)
  );

endmodule
