// ============================================================================
// ow_seq_fetch.sv : instruction fetch, checks and loop control
// ============================================================================

module ow_seq_fetch
  import ow_pkg::*;
  import ow_seq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       launch,
    input  logic                       go,
    input  mode_e                      mode,
    input  logic      [PROG_IDX_W-1:0] diag_index,
    input  geometry_t                  geometry,
    input  range_t    [    RANGES-1:0] ranges,
    input  window_t   [   WINDOWS-1:0] windows,
    input  logic                       window_commit,
    output logic      [PROG_IDX_W-1:0] rd_addr,
    input  logic      [   INSTR_W-1:0] rd_data,
    output logic                       pass_valid,
    input  logic                       pass_ready,
    output pass_t                      pass
);

  // The program counter has one bit more than an index, so running off the
  // end of the store shows up as index 64.
  localparam int unsigned PC_W = PROG_IDX_W + 1;
  localparam logic [PROG_IDX_W-1:0] LAST_INDEX = PROG_IDX_W'(PROG_DEPTH - 1);

  typedef enum logic [2:0] {
    FETCH_IDLE   = 3'd0,
    FETCH_READ   = 3'd1,
    FETCH_EXEC   = 3'd2,
    FETCH_UNWIND = 3'd3,
    FETCH_HALT   = 3'd4
  } fetch_state_e;

  fetch_state_e                  state;
  logic         [      PC_W-1:0] pc;
  logic         [PROG_IDX_W-1:0] index;
  logic                          past_end;
  logic         [    ITER_W-1:0] diag_count;

  assign index    = pc[PROG_IDX_W-1:0];
  assign past_end = pc[PROG_IDX_W];
  assign rd_addr  = index;

  // ==========================================================================
  // Instruction views
  // ==========================================================================
  // Each format uses only its own fields of the word
  /* verilator lint_off UNUSEDSIGNAL */
  opcode_e        opcode;
  element_instr_t element;
  loop_instr_t    loop;
  hammer_instr_t  hammer;
  range_t         span;

  assign opcode  = opcode_e'(rd_data[INSTR_W-1-:4]);
  assign element = element_instr_t'(rd_data);
  assign loop    = loop_instr_t'(rd_data);
  assign hammer  = hammer_instr_t'(rd_data);
  assign span    = ranges[element.range_sel];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Loop stack
  // ==========================================================================
  logic                  loop_push;
  logic                  loop_pop;
  logic                  loop_again;
  logic                  loop_empty;
  logic                  loop_full;
  logic [PROG_IDX_W-1:0] loop_first;
  logic [PROG_IDX_W-1:0] loop_last;
  logic                  loop_final;
  logic [    ITER_W-1:0] loop_iteration;

  ow_seq_loop u_loop (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (launch),
      .push         (loop_push),
      .push_first   (index + 1'b1),
      .push_last    (loop.last),
      .push_count   (loop.count),
      .pop          (loop_pop),
      .again        (loop_again),
      .empty        (loop_empty),
      .full         (loop_full),
      .top_first    (loop_first),
      .top_last     (loop_last),
      .top_final    (loop_final),
      .top_iteration(loop_iteration)
  );

  // ==========================================================================
  // Element checks
  // ==========================================================================
  logic               ops_bad;
  logic               range_bad;
  logic [WINDOWS-1:0] element_hits;
  logic               window_bad;

  assign ops_bad = element.op_count == '0 || element.op_count > 3'(MAX_OPS);

  assign range_bad =
      span.first.col > span.last.col || span.last.col > geometry.col_last ||
      span.first.row > span.last.row || span.last.row > geometry.row_last ||
      span.first.ba > span.last.ba || span.last.ba > geometry.ba_last ||
      span.first.bg > span.last.bg || span.last.bg > geometry.bg_last ||
      span.first.rank > span.last.rank || span.last.rank > geometry.rank_last;

  assign element_hits = window_hits(
      windows, span.first.rank, span.last.rank, span.first.row, span.last.row
  );
  assign window_bad = mode != MODE_OFFLINE && element_hits == '0;

  // ==========================================================================
  // Hammer checks
  // ==========================================================================
  logic               hammer_range_bad;
  logic [WINDOWS-1:0] hammer_hits;
  logic               hammer_window_bad;

  assign hammer_range_bad =
      hammer.rank > geometry.rank_last || hammer.bg > geometry.bg_last ||
      hammer.ba > geometry.ba_last || hammer.row_a > geometry.row_last ||
      hammer.row_b > geometry.row_last;

  assign hammer_hits = window_hits(windows, hammer.rank, hammer.rank, hammer.row_a, hammer.row_b);
  assign hammer_window_bad = mode != MODE_OFFLINE && hammer_hits == '0;

  // ==========================================================================
  // Loop checks
  // ==========================================================================
  logic loop_bad;

  assign loop_bad = loop.count == '0 || loop.last <= index || loop_full ||
      (!loop_empty && loop.last > loop_last);

  // ==========================================================================
  // Decode
  // ==========================================================================
  // issue_pass: the instruction hands a pass to the emitter
  // terminal: the program ends after that pass
  pass_kind_e               issue_kind;
  error_e                   issue_error;
  logic       [WINDOWS-1:0] issue_hits;
  logic                     issue_pass;
  logic                     terminal;
  logic                     enter_loop;

  always_comb begin
    issue_kind  = PASS_ERROR;
    issue_error = ERR_NONE;
    issue_hits  = '0;
    issue_pass  = 1'b1;
    terminal    = 1'b0;
    enter_loop  = 1'b0;

    if (past_end) begin
      issue_error = ERR_OPCODE;
      terminal    = 1'b1;
    end else if (mode == MODE_DIAG && opcode != OPC_ELEMENT) begin
      issue_error = ERR_OPCODE;
      terminal    = 1'b1;
    end else begin
      unique case (opcode)
        OPC_END: begin
          issue_kind = PASS_END;
          terminal   = 1'b1;
        end
        OPC_ELEMENT: begin
          if (ops_bad) begin
            issue_error = ERR_EMPTY_ELEM;
            terminal    = 1'b1;
          end else if (range_bad) begin
            issue_error = ERR_RANGE;
            terminal    = 1'b1;
          end else if (window_bad) begin
            issue_error = ERR_WINDOW;
            terminal    = 1'b1;
          end else begin
            issue_kind = PASS_ELEMENT;
            issue_hits = element_hits;
          end
        end
        OPC_LOOP: begin
          if (loop_bad) begin
            issue_error = ERR_LOOP;
            terminal    = 1'b1;
          end else begin
            issue_pass = 1'b0;
            enter_loop = 1'b1;
          end
        end
        OPC_HAMMER: begin
          if (hammer_range_bad) begin
            issue_error = ERR_RANGE;
            terminal    = 1'b1;
          end else if (hammer_window_bad) begin
            issue_error = ERR_WINDOW;
            terminal    = 1'b1;
          end else begin
            issue_kind = PASS_HAMMER;
            issue_hits = hammer_hits;
          end
        end
        OPC_PAUSE: issue_kind = PASS_PAUSE;
        default: begin
          issue_error = ERR_OPCODE;
          terminal    = 1'b1;
        end
      endcase
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================
  logic pass_held;
  logic recheck_q;
  logic held_pass;
  logic pass_taken;
  logic slot_free;
  logic exec_go;
  logic unwind_go;
  logic at_loop_end;
  logic next_pass;

  assign pass_taken = pass_valid && pass_ready;
  assign slot_free = !pass_held || pass_taken;
  assign at_loop_end = !loop_empty && loop_last == index;

  // exec_go: the instruction in EXEC completes this cycle
  assign exec_go = state == FETCH_EXEC && (slot_free || !issue_pass);
  assign unwind_go = state == FETCH_UNWIND;

  // After a pass, or while unwinding, the program either repeats the
  // innermost body, leaves the innermost loop or moves on by one.
  assign next_pass = (exec_go && issue_pass && !terminal && mode != MODE_DIAG) || unwind_go;

  assign loop_push = exec_go && enter_loop;
  assign loop_again = next_pass && at_loop_end && !loop_final;
  assign loop_pop = next_pass && at_loop_end && loop_final;

  fetch_state_e              state_next;
  logic         [  PC_W-1:0] pc_next;
  logic         [ITER_W-1:0] diag_count_next;

  always_comb begin
    state_next      = state;
    pc_next         = pc;
    diag_count_next = diag_count;
    if (launch) begin
      state_next      = FETCH_IDLE;
      pc_next         = mode == MODE_DIAG ? {1'b0, diag_index} : '0;
      diag_count_next = '0;
    end else begin
      unique case (state)
        FETCH_IDLE: begin
          if (go) begin
            state_next = FETCH_READ;
          end
        end

        FETCH_READ: state_next = FETCH_EXEC;

        FETCH_EXEC: begin
          if (exec_go) begin
            if (terminal) begin
              state_next = FETCH_HALT;
            end else if (mode == MODE_DIAG) begin
              diag_count_next = diag_count + 1'b1;
            end else if (enter_loop) begin
              pc_next    = pc + 1'b1;
              state_next = FETCH_READ;
            end else if (loop_pop) begin
              state_next = FETCH_UNWIND;
            end else if (loop_again) begin
              pc_next    = {1'b0, loop_first};
              state_next = FETCH_READ;
            end else begin
              pc_next    = pc + 1'b1;
              state_next = FETCH_READ;
            end
          end
        end

        // A window error cleared by a recheck ends the halt. The pass is
        // then completed as in EXEC, and a diagnostic run repeats again.
        FETCH_HALT: begin
          if (held_pass && mode == MODE_DIAG) begin
            diag_count_next = diag_count + 1'b1;
            state_next      = FETCH_EXEC;
          end else if (held_pass) begin
            state_next = FETCH_UNWIND;
          end
        end

        FETCH_UNWIND: begin
          if (loop_pop) begin
            state_next = FETCH_UNWIND;
          end else if (loop_again) begin
            pc_next    = {1'b0, loop_first};
            state_next = FETCH_READ;
          end else begin
            pc_next    = pc + 1'b1;
            state_next = FETCH_READ;
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FETCH_IDLE;
      pc         <= '0;
      diag_count <= '0;
    end else begin
      state      <= state_next;
      pc         <= pc_next;
      diag_count <= diag_count_next;
    end
  end

  // ==========================================================================
  // Pass register
  // ==========================================================================
  // The fetch side runs one pass ahead, so a commit can change the windows
  // between the check of a pass and its start. A pass held after a commit
  // pulse is withdrawn for one cycle and checked again against the new set,
  // which can also clear a window error found at its decode. A pass taken in
  // the cycle of the pulse keeps its old check, and the sequencer counts its
  // windows as in use in that cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  hammer_instr_t               held_hammer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        held_is_hammer;
  logic          [WINDOWS-1:0] held_hits;
  logic                        held_started;
  logic                        held_refused;
  logic                        held_fail;

  assign held_hammer    = hammer_instr_t'(pass.instr);
  assign held_is_hammer = held_hammer.opcode == OPC_HAMMER;
  assign held_started   = pass.kind == PASS_ELEMENT || pass.kind == PASS_HAMMER;
  assign held_refused   = pass.kind == PASS_ERROR && pass.error == ERR_WINDOW;

  always_comb begin
    if (held_is_hammer) begin
      held_hits = window_hits(windows, held_hammer.rank, held_hammer.rank, held_hammer.row_a,
                              held_hammer.row_b);
    end else begin
      held_hits = window_hits(windows, pass.span.first.rank, pass.span.last.rank,
                              pass.span.first.row, pass.span.last.row);
    end
  end

  assign held_fail = recheck_q && held_started && mode != MODE_OFFLINE && held_hits == '0;
  assign held_pass = recheck_q && held_refused && held_hits != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || launch) begin
      pass_held <= 1'b0;
    end else if (exec_go && issue_pass) begin
      pass_held <= 1'b1;
    end else if (pass_taken) begin
      pass_held <= 1'b0;
    end
  end

  // The pulse announces the new set, which is active from the next cycle,
  // so a pass decoded in the cycle of the pulse is checked again as well.
  logic pass_kept;

  assign pass_kept = (exec_go && issue_pass) || (pass_held && !pass_taken);

  always_ff @(posedge clk) begin
    if (!rst_n || launch) begin
      recheck_q <= 1'b0;
    end else begin
      recheck_q <= window_commit && pass_kept;
    end
  end

  assign pass_valid = pass_held && !recheck_q;

  always_ff @(posedge clk) begin
    if (exec_go && issue_pass) begin
      pass.kind      <= issue_kind;
      pass.index     <= past_end ? LAST_INDEX : index;
      pass.iteration <= mode == MODE_DIAG ? diag_count : loop_empty ? '0 : loop_iteration;
      pass.error     <= issue_error;
      pass.span      <= span;
      pass.hits      <= issue_hits;
      pass.instr     <= rd_data;
    end else if (recheck_q) begin
      pass.hits <= held_hits;
      if (held_fail || held_pass) begin
        pass.kind  <= held_fail ? PASS_ERROR : held_is_hammer ? PASS_HAMMER : PASS_ELEMENT;
        pass.error <= held_fail ? ERR_WINDOW : ERR_NONE;
      end
    end
  end

endmodule
