// ============================================================================
// ow_seq_emit.sv : step emitter for elements, hammer and pause
// ============================================================================

module ow_seq_emit
  import ow_pkg::*;
  import ow_seq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    launch,
    input  logic                    enable,
    input  logic                    quiet,
    input  logic                    engine_idle,
    input  logic                    drain_busy,
    input  logic                    announce_new,
    input  logic                    release_windows,
    input  logic                    pass_valid,
    output logic                    pass_ready,
    input  pass_t                   pass,
    output logic                    step_valid,
    input  logic                    step_ready,
    output step_t                   step,
    output logic                    finish,
    output logic                    fail,
    output error_e                  fail_code,
    output logic   [PROG_IDX_W-1:0] fail_index,
    output logic                    idle,
    output logic   [   WINDOWS-1:0] in_use,
    output logic   [PROG_IDX_W-1:0] running_index
);

  localparam int unsigned PAIR_W = 20;

  typedef enum logic [2:0] {
    EMIT_IDLE        = 3'd0,
    EMIT_WALK        = 3'd1,
    EMIT_HAMMER      = 3'd2,
    EMIT_PAUSE_WAIT  = 3'd3,
    EMIT_PAUSE_COUNT = 3'd4
  } emit_state_e;

  emit_state_e                  state;

  // ==========================================================================
  // Pass views
  // ==========================================================================
  // Each format uses only its own fields of the word
  /* verilator lint_off UNUSEDSIGNAL */
  element_instr_t               element;
  hammer_instr_t                hammer;
  pause_instr_t                 pause;
  /* verilator lint_on UNUSEDSIGNAL */
  op_t            [MAX_OPS-1:0] element_ops;
  logic                         element_writes;
  logic                         element_reads;
  background_e                  element_background;

  assign element = element_instr_t'(pass.instr);
  assign hammer  = hammer_instr_t'(pass.instr);
  assign pause   = pause_instr_t'(pass.instr);

  // Ops past the op count are cleared so they cannot reach issue
  always_comb begin
    element_writes = 1'b0;
    element_reads  = 1'b0;
    for (int k = 0; k < MAX_OPS; k++) begin
      if (3'(k) < element.op_count) begin
        element_ops[k] = element.ops[k];
        element_writes = element_writes || element.ops[k].write;
        element_reads  = element_reads || !element.ops[k].write;
      end else begin
        element_ops[k] = '0;
      end
    end
  end

  // Background 7 marks hammer reads, so every code above keyed runs solid
  assign element_background = element.background > BG_KEYED ? BG_SOLID : element.background;

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // prev_write: the last pass that emitted steps had a write
  // force_fence: a pause ran since that pass
  logic               prev_write;
  logic               force_fence;
  logic               take;
  logic               sent;
  logic               load_element;
  logic               load_hammer;
  logic               load_pause;
  logic               walk_last;
  logic               hammer_last;
  logic [WINDOWS-1:0] in_use_q;
  logic               pass_starts;
  logic               pass_fenced;
  logic               pass_releases;
  logic               start_blocked;

  // An element or hammer never starts during a window drain, nor in the
  // cycle that announces a set with a new window, whose drain shows only
  // from the next cycle. A fenced pass that leaves windows of earlier passes
  // also waits for the engine to drain, because that boundary releases them.
  // Without such windows the fence is left to issue to keep the rate of a run
  // in one window. A hammer step, and the fence that a pause leaves on the
  // next element, order the ops but release no window at this start, so only
  // a write in this or the last pass with steps counts. A pause after or
  // before a writing pass releases the windows itself once the engine is
  // empty (windows in use, below).
  assign pass_starts = pass.kind == PASS_ELEMENT || pass.kind == PASS_HAMMER;
  assign pass_fenced = (pass.kind == PASS_ELEMENT && element_writes) || prev_write;
  assign pass_releases = (in_use_q & ~pass.hits) != '0;
  assign start_blocked = pass_starts &&
                         (drain_busy || announce_new ||
                          (pass_fenced && pass_releases && !engine_idle));

  assign pass_ready = enable && state == EMIT_IDLE && !step_valid && !start_blocked;
  assign take = pass_valid && pass_ready;
  assign sent = step_valid && step_ready;
  assign load_element = take && pass.kind == PASS_ELEMENT;
  assign load_hammer = take && pass.kind == PASS_HAMMER && hammer.count != '0;
  assign load_pause = take && pass.kind == PASS_PAUSE;

  // ==========================================================================
  // Address walk
  // ==========================================================================
  phys_t walk_phys;

  ow_seq_walk u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (load_element),
      .span   (pass.span),
      .fast   (element.fast),
      .down   (element.down),
      .advance(enable && state == EMIT_WALK && sent && !walk_last),
      .phys   (walk_phys),
      .last   (walk_last)
  );

  // ==========================================================================
  // Hammer
  // ==========================================================================
  logic               hammer_q;
  logic               row_b_q;
  logic  [PAIR_W-1:0] pairs_left;
  logic  [ ROW_W-1:0] row_a_q;
  logic  [ ROW_W-1:0] row_b_addr_q;
  logic  [RANK_W-1:0] hammer_rank_q;
  logic  [  BG_W-1:0] hammer_bg_q;
  logic  [  BA_W-1:0] hammer_ba_q;
  phys_t              hammer_phys;

  assign hammer_last = row_b_q && pairs_left == PAIR_W'(1);

  always_comb begin
    hammer_phys      = '0;
    hammer_phys.rank = hammer_rank_q;
    hammer_phys.bg   = hammer_bg_q;
    hammer_phys.ba   = hammer_ba_q;
    hammer_phys.row  = row_b_q ? row_b_addr_q : row_a_q;
  end

  // A pass is loaded only in EMIT_IDLE, so a load never meets a count. The
  // two are separate ifs because an else-if chain of exclusive conditions
  // leaves an open value in the equivalence reference. The pause counter and
  // the step register below follow the same rule.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_b_q    <= 1'b0;
      pairs_left <= '0;
    end else begin
      if (load_hammer) begin
        row_b_q    <= 1'b0;
        pairs_left <= hammer.count;
      end
      if (enable && state == EMIT_HAMMER && sent) begin
        row_b_q <= !row_b_q;
        if (row_b_q) begin
          pairs_left <= pairs_left - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_a_q       <= '0;
      row_b_addr_q  <= '0;
      hammer_rank_q <= '0;
      hammer_bg_q   <= '0;
      hammer_ba_q   <= '0;
    end else if (load_hammer) begin
      row_a_q       <= hammer.row_a;
      row_b_addr_q  <= hammer.row_b;
      hammer_rank_q <= hammer.rank;
      hammer_bg_q   <= hammer.bg;
      hammer_ba_q   <= hammer.ba;
    end
  end

  // ==========================================================================
  // Pause
  // ==========================================================================
  logic [31:0] pause_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pause_left <= '0;
    end else begin
      if (load_pause) begin
        pause_left <= pause.cycles;
      end
      if (state == EMIT_PAUSE_COUNT && pause_left != '0) begin
        pause_left <= pause_left - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pass state
  // ==========================================================================
  emit_state_e state_next;
  logic        prev_write_next;
  logic        force_fence_next;

  always_comb begin
    state_next       = state;
    prev_write_next  = prev_write;
    force_fence_next = force_fence;
    if (launch) begin
      state_next       = EMIT_IDLE;
      prev_write_next  = 1'b0;
      force_fence_next = 1'b0;
    end else if (!enable) begin
      state_next = EMIT_IDLE;
    end else begin
      unique case (state)
        EMIT_IDLE: begin
          if (load_element) begin
            state_next       = EMIT_WALK;
            prev_write_next  = element_writes;
            force_fence_next = 1'b0;
          end else if (load_hammer) begin
            state_next       = EMIT_HAMMER;
            prev_write_next  = 1'b0;
            force_fence_next = 1'b0;
          end else if (load_pause) begin
            state_next = EMIT_PAUSE_WAIT;
          end
        end
        EMIT_WALK: begin
          if (sent && walk_last) begin
            state_next = EMIT_IDLE;
          end
        end
        EMIT_HAMMER: begin
          if (sent && hammer_last) begin
            state_next = EMIT_IDLE;
          end
        end
        EMIT_PAUSE_WAIT: begin
          if (quiet) begin
            state_next = EMIT_PAUSE_COUNT;
          end
        end
        EMIT_PAUSE_COUNT: begin
          if (pause_left == '0) begin
            state_next       = EMIT_IDLE;
            prev_write_next  = 1'b0;
            force_fence_next = 1'b1;
          end
        end
        default: state_next = EMIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= EMIT_IDLE;
      prev_write  <= 1'b0;
      force_fence <= 1'b0;
    end else begin
      state       <= state_next;
      prev_write  <= prev_write_next;
      force_fence <= force_fence_next;
    end
  end

  // ==========================================================================
  // Step register
  // ==========================================================================
  // A presented step stays until it is taken, also after an abort or a fatal
  // error. Issue drops it then because halt is high. A load needs an empty
  // step register and a send a full one.
  logic                         fence_q;
  op_t         [   MAX_OPS-1:0] ops_q;
  logic        [           2:0] op_count_q;
  background_e                  background_q;
  logic        [PROG_IDX_W-1:0] element_q;
  logic        [    ITER_W-1:0] iteration_q;
  logic                         row_order_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
    end else begin
      if (load_element || load_hammer) begin
        step_valid <= 1'b1;
      end
      if (sent && (!enable || (state == EMIT_WALK && walk_last) ||
                   (state == EMIT_HAMMER && hammer_last))) begin
        step_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hammer_q     <= 1'b0;
      fence_q      <= 1'b0;
      ops_q        <= '0;
      op_count_q   <= '0;
      background_q <= BG_SOLID;
      element_q    <= '0;
      iteration_q  <= '0;
      row_order_q  <= 1'b0;
    end else begin
      if (load_element) begin
        hammer_q     <= 1'b0;
        fence_q      <= element_writes || prev_write || force_fence;
        ops_q        <= element_ops;
        op_count_q   <= element.op_count;
        background_q <= element_background;
        element_q    <= pass.index;
        iteration_q  <= pass.iteration;
        row_order_q  <= element_writes && element_reads;
      end
      if (load_hammer) begin
        hammer_q     <= 1'b1;
        fence_q      <= 1'b1;
        ops_q        <= '0;
        op_count_q   <= 3'd1;
        background_q <= BG_NONE;
        element_q    <= pass.index;
        iteration_q  <= pass.iteration;
        row_order_q  <= 1'b0;
      end
      if (sent && enable && !hammer_q) begin
        fence_q <= 1'b0;
      end
    end
  end

  always_comb begin
    step            = '0;
    step.phys       = hammer_q ? hammer_phys : walk_phys;
    step.ops        = ops_q;
    step.op_count   = op_count_q;
    step.background = background_q;
    step.element    = element_q;
    step.iteration  = iteration_q;
    step.fence      = fence_q;
    step.row_order  = row_order_q;
  end

  // ==========================================================================
  // Windows in use
  // ==========================================================================
  // A started element or hammer marks the windows that hold its range. A
  // fenced start replaces the mask, because it either waited for the engine
  // to drain or the old mask lies within its own.
  //
  // A pause is a fenced boundary too when the pass before it or the element
  // behind it writes. It clears the mask only once the engine is empty,
  // because windows_busy follows the mask and must cover every op still owed
  // a response. The next pass can arrive during the count.
  logic [PROG_IDX_W-1:0] running_q;
  logic                  mark;
  logic                  in_pause;
  logic                  next_writes;
  logic                  pause_release;

  assign mark = load_element || load_hammer;
  assign in_pause = state == EMIT_PAUSE_WAIT || state == EMIT_PAUSE_COUNT;
  assign next_writes = pass_valid && pass.kind == PASS_ELEMENT && element_writes;
  assign pause_release = enable && in_pause && engine_idle && (prev_write || next_writes);

  always_ff @(posedge clk) begin
    if (!rst_n || launch || release_windows) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= '0;
    end else if (mark || load_pause) begin
      running_q <= pass.index;
    end
  end

  always_comb begin
    if (mark && pass_fenced) begin
      in_use = pass.hits;
    end else if (mark) begin
      in_use = in_use_q | pass.hits;
    end else if (pause_release) begin
      in_use = '0;
    end else begin
      in_use = in_use_q;
    end
  end

  assign running_index = mark ? pass.index : running_q;

  // ==========================================================================
  // Events
  // ==========================================================================
  assign finish        = take && pass.kind == PASS_END;
  assign fail          = take && pass.kind == PASS_ERROR;
  assign fail_code     = pass.error;
  assign fail_index    = pass.index;
  assign idle          = state == EMIT_IDLE && !step_valid;

endmodule
