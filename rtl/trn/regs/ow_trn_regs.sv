// ============================================================================
// ow_trn_regs.sv : training block APB registers, run control and interrupt
// ============================================================================

module ow_trn_regs
  import ow_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    // verilator lint_off UNUSEDSIGNAL
    // Every write is a whole word and protection is not checked
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    ow_trn_cfg_if.regs    cfg,
    ow_trn_run_if.regs    run,
    ow_trn_stat_if.regs   stat,
    ow_trn_access_if.regs access,
    ow_trn_code_if.source override,
    input  logic          override_spacing,   // read DQS and gate spacing runs
    output logic          override_buffered
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // Code, edge and fail reads wait this many cycles in the access phase for
  // the code store, and for its reset walk after a block reset.
  localparam int unsigned ACCESS_LATENCY = 2;
  localparam int unsigned WALK_CYCLES = 64;
  localparam int unsigned ACCESS_WAIT_W = 2;
  localparam int unsigned WALK_W = $clog2(WALK_CYCLES + 1);
  localparam int unsigned BURSTS_MAX = 16;
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_TRACK_EN = 2;
  localparam int unsigned CTRL_FLAG_CLEAR = 3;
  localparam int unsigned PROTO_W = 16;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic              aligned;
  logic              drift_hit;
  logic              collapse_hit;
  logic              fail_hit;
  logic [RANK_W-1:0] word_rank;
  logic [       1:0] fail_word;
  logic              cfg_hit;
  logic              cfg_locked;
  logic [      31:0] cfg_word;

  assign aligned = apb_paddr[1:0] == 2'b00;
  assign drift_hit    = aligned && apb_paddr >= REG_DRIFT_FLAG &&
                        apb_paddr <= REG_DRIFT_FLAG + APB_ADDR_W'(4 * (RANKS - 1));
  assign collapse_hit = aligned && apb_paddr >= REG_COLLAPSE &&
                        apb_paddr <= REG_COLLAPSE + APB_ADDR_W'(4 * (RANKS - 1));
  assign fail_hit = aligned && apb_paddr >= REG_FAIL_DATA && apb_paddr <= REG_FAIL_DATA + 12'h00C;
  assign word_rank    = drift_hit ? RANK_W'((apb_paddr - REG_DRIFT_FLAG) >> 2) :
                                    RANK_W'((apb_paddr - REG_COLLAPSE) >> 2);
  assign fail_word = 2'((apb_paddr - REG_FAIL_DATA) >> 2);

  logic local_hit;
  logic writable;
  logic locked;
  logic slow_read;
  logic load_refused;

  // A LOAD bit needs its rank marked present by the same write
  assign load_refused = apb_paddr == REG_RANKS && (apb_pwdata[11:8] & ~apb_pwdata[7:4]) != '0;

  always_comb begin
    local_hit = 1'b1;
    writable  = 1'b1;
    locked    = 1'b0;
    slow_read = 1'b0;
    if (cfg_hit) begin
      locked = cfg_locked;
    end else if (drift_hit || collapse_hit) begin
      writable = 1'b0;
    end else if (fail_hit) begin
      writable  = 1'b0;
      slow_read = 1'b1;
    end else begin
      unique case (apb_paddr)
        REG_ID, REG_STATUS, REG_TRACK_STAT, REG_CYCLES: begin
          writable = 1'b0;
        end
        REG_EDGE_DATA: begin
          writable  = 1'b0;
          slow_read = 1'b1;
        end
        REG_CODE_DATA: begin
          slow_read = 1'b1;
        end
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PROTO_ERR, REG_CODE_SEL, REG_EDGE_SEL,
        REG_FAIL_SEL: begin
          writable = 1'b1;
        end
        default: begin
          local_hit = 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // Register state
  // ==========================================================================
  logic [  IRQ_CAUSES-1:0] irq_status_q;
  logic [  IRQ_CAUSES-1:0] irq_enable_q;
  logic                    track_enable_q;
  logic [     PROTO_W-1:0] proto_count_q;
  logic [      RANK_W-1:0] code_rank_q;
  logic [ CODE_KIND_W-1:0] code_kind_q;
  logic [CODE_INDEX_W-1:0] code_index_q;
  logic [      RANK_W-1:0] edge_rank_q;
  logic                    edge_write_q;
  logic [       BIT_W-1:0] edge_bit_q;
  logic [      RANK_W-1:0] fail_rank_q;
  logic [      STEP_W-1:0] fail_step_q;
  logic                    irq_q;

  // Command pulses
  logic                    start_q;
  logic                    abort_q;
  logic                    flag_clear_q;
  logic [       RANKS-1:0] load_q;

  // A START in flight counts as busy, so the sequencer's flag may follow one
  // cycle after the pulse.
  logic                    busy;

  assign busy = run.busy || start_q;

  // ==========================================================================
  // Checks of START and overrides
  // ==========================================================================
  logic [ RANKS-1:0] train_mask;
  logic [ RANKS-1:0] present_mask;
  logic [ STEPS-1:0] step_mask;
  logic [VOTE_W-1:0] sweep_bursts;
  logic              start_settings_ok;
  logic              start_blocked;
  logic              code_kind_known;
  logic              code_index_ok;
  logic              code_value_ok;
  logic              override_blocked;

  assign start_blocked = busy || train_mask == '0 || (train_mask & ~present_mask) != '0 ||
                         step_mask == '0 || sweep_bursts == '0 ||
                         sweep_bursts > VOTE_W'(BURSTS_MAX) || !start_settings_ok;

  assign code_kind_known = code_kind_q < CODE_KIND_W'(CODE_KINDS);
  assign code_index_ok = code_per_bit(
      code_kind_e'(code_kind_q)
  ) ? code_index_q < CODE_INDEX_W'(BITS) : code_index_q < CODE_INDEX_W'(BYTES);
  assign code_value_ok = apb_pwdata <= 32'(code_max(code_kind_e'(code_kind_q)));
  assign override_blocked = (busy && run.training[code_rank_q]) || !code_kind_known ||
                            !code_index_ok || !code_value_ok;

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // The decode is registered in the setup phase, which APB holds stable into
  // the access phase. Checks against run status are made in the access
  // phase, because the status can change between the two phases.
  logic                     access_phase;
  logic                     capture;
  logic                     decoded_q;
  logic                     write_q;
  logic                     slow_read_q;
  logic                     code_write_q;
  logic                     read_error_q;
  logic                     write_refused_q;
  logic                     locked_q;
  logic                     start_write_q;
  logic [             31:0] read_data;
  logic [             31:0] read_data_q;
  logic [ACCESS_WAIT_W-1:0] wait_q;
  logic [       WALK_W-1:0] walk_q;
  logic                     walk_done;
  logic                     override_ready;
  logic                     write_error;
  logic                     write_fire;

  assign access_phase = apb_psel && apb_penable;
  assign capture      = apb_psel && !(access_phase && apb_pready);
  assign walk_done    = walk_q == WALK_W'(WALK_CYCLES);

  // An access whose setup phase fell in reset is decoded in its first access
  // cycle and completes one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_q <= 1'b0;
    end else begin
      decoded_q <= capture;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      write_q <= apb_pwrite;
      slow_read_q <= !apb_pwrite && local_hit && slow_read;
      code_write_q <= apb_pwrite && local_hit && apb_paddr == REG_CODE_DATA;
      read_error_q <= !apb_pwrite && !local_hit;
      write_refused_q <= !local_hit || !writable || load_refused;
      locked_q <= locked;
      start_write_q   <= local_hit && apb_paddr == REG_CTRL && apb_pwdata[CTRL_START] &&
          !apb_pwdata[CTRL_ABORT];
      read_data_q <= local_hit ? read_data : '0;
    end
  end

  // Access-phase wait of the slow reads
  always_ff @(posedge clk) begin
    if (!rst_n || !access_phase || apb_pready) begin
      wait_q <= '0;
    end else if (decoded_q && slow_read_q && wait_q != ACCESS_WAIT_W'(ACCESS_LATENCY)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else if (!walk_done) begin
      walk_q <= walk_q + 1'b1;
    end
  end

  assign write_error = write_refused_q || (locked_q && (busy || run.owned)) ||
                       (start_write_q && start_blocked) || (code_write_q && override_blocked);

  always_comb begin
    if (!rst_n || !access_phase || !decoded_q) begin
      apb_pready = 1'b0;
    end else if (slow_read_q) begin
      apb_pready = wait_q == ACCESS_WAIT_W'(ACCESS_LATENCY) && walk_done;
    end else if (code_write_q && !write_error) begin
      apb_pready = override_ready;
    end else begin
      apb_pready = 1'b1;
    end
  end

  assign write_fire  = apb_pready && write_q && !write_error;
  assign apb_pslverr = apb_pready && (write_q ? write_error : read_error_q);
  assign apb_prdata  = apb_pready && !write_q ? read_data_q : '0;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  logic [31:0] status_word;
  logic [31:0] track_stat_word;
  logic [31:0] drift_word;

  // The sequencer takes a START pulse one cycle after it, so a STATUS read
  // in that cycle shows the run's start from the pulse itself.
  always_comb begin
    status_word        = '0;
    status_word[2:0]   = start_q ? STATE_RUNNING : run.state;
    status_word[3]     = busy;
    status_word[4]     = run.owned;
    status_word[6:5]   = run.rank;
    status_word[10:8]  = run.step;
    status_word[15:12] = run.trackable;
    status_word[19:16] = start_q ? train_mask : run.training;
  end

  assign track_stat_word = {run.skips_in_row, run.windows_skipped, run.windows_run};

  always_comb begin
    drift_word        = '0;
    drift_word[8:0]   = stat.drift_read[word_rank];
    drift_word[17:9]  = stat.drift_gate[word_rank];
    drift_word[26:18] = stat.drift_write[word_rank];
  end

  always_comb begin
    read_data = '0;
    if (cfg_hit) begin
      read_data = cfg_word;
    end else if (drift_hit) begin
      read_data = drift_word;
    end else if (collapse_hit) begin
      read_data[BYTES-1:0] = stat.collapse[word_rank];
    end else if (fail_hit) begin
      unique case (fail_word)
        2'd0:    read_data = access.fail_bits[31:0];
        2'd1:    read_data = access.fail_bits[63:32];
        2'd2:    read_data[BITS-65:0] = access.fail_bits[BITS-1:64];
        default: read_data[BYTES-1:0] = access.fail_bytes;
      endcase
    end else begin
      unique case (apb_paddr)
        REG_ID:         read_data = TRN_ID_VALUE;
        REG_CTRL:       read_data[CTRL_TRACK_EN] = track_enable_q;
        REG_STATUS:     read_data = status_word;
        REG_IRQ_STATUS: read_data[IRQ_CAUSES-1:0] = irq_status_q;
        REG_IRQ_ENABLE: read_data[IRQ_CAUSES-1:0] = irq_enable_q;
        REG_TRACK_STAT: read_data = track_stat_word;
        REG_PROTO_ERR:  read_data[PROTO_W-1:0] = proto_count_q;
        REG_CODE_SEL: begin
          read_data[6:0]   = code_index_q;
          read_data[10:8]  = code_kind_q;
          read_data[13:12] = code_rank_q;
        end
        REG_CODE_DATA: begin
          if (code_kind_known && code_index_ok) begin
            read_data[CODE_W-1:0] = access.code_value;
          end
        end
        REG_EDGE_SEL: begin
          read_data[6:0]   = edge_bit_q;
          read_data[8]     = edge_write_q;
          read_data[13:12] = edge_rank_q;
        end
        REG_EDGE_DATA: begin
          read_data[10:0]  = access.edge_left;
          read_data[26:16] = access.edge_right;
        end
        REG_FAIL_SEL: begin
          read_data[2:0] = fail_step_q;
          read_data[5:4] = fail_rank_q;
        end
        REG_CYCLES:     read_data = run.cycles;
        default:        read_data = '0;
      endcase
    end
  end

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  ow_trn_regs_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .offset           (apb_paddr),
      .write            (write_fire && cfg_hit),
      .write_data       (apb_pwdata),
      .hit              (cfg_hit),
      .locked           (cfg_locked),
      .read_word        (cfg_word),
      .track_enable     (track_enable_q),
      .train_mask       (train_mask),
      .present_mask     (present_mask),
      .step_mask        (step_mask),
      .sweep_bursts     (sweep_bursts),
      .start_settings_ok(start_settings_ok),
      .cfg              (cfg)
  );

  // ==========================================================================
  // Local register writes
  // ==========================================================================
  logic write_ctrl;

  assign write_ctrl = write_fire && apb_paddr == REG_CTRL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q   <= '0;
      track_enable_q <= 1'b0;
      code_rank_q    <= '0;
      code_kind_q    <= '0;
      code_index_q   <= '0;
      edge_rank_q    <= '0;
      edge_write_q   <= 1'b0;
      edge_bit_q     <= '0;
      fail_rank_q    <= '0;
      fail_step_q    <= '0;
    end else if (write_fire) begin
      unique case (apb_paddr)
        REG_CTRL:       track_enable_q <= apb_pwdata[CTRL_TRACK_EN];
        REG_IRQ_ENABLE: irq_enable_q <= apb_pwdata[IRQ_CAUSES-1:0];
        REG_CODE_SEL: begin
          code_index_q <= apb_pwdata[6:0];
          code_kind_q  <= apb_pwdata[10:8];
          code_rank_q  <= apb_pwdata[13:12];
        end
        REG_EDGE_SEL: begin
          edge_bit_q   <= apb_pwdata[6:0];
          edge_write_q <= apb_pwdata[8];
          edge_rank_q  <= apb_pwdata[13:12];
        end
        REG_FAIL_SEL: begin
          fail_step_q <= apb_pwdata[2:0];
          fail_rank_q <= apb_pwdata[5:4];
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  // ABORT is passed on only while a run is busy, and a write with START and
  // ABORT never starts one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q      <= 1'b0;
      abort_q      <= 1'b0;
      flag_clear_q <= 1'b0;
      load_q       <= '0;
    end else begin
      start_q      <= write_ctrl && apb_pwdata[CTRL_START] && !apb_pwdata[CTRL_ABORT];
      abort_q      <= write_ctrl && apb_pwdata[CTRL_ABORT] && run.busy;
      flag_clear_q <= write_ctrl && apb_pwdata[CTRL_FLAG_CLEAR];
      load_q       <= (write_fire && apb_paddr == REG_RANKS) ? apb_pwdata[11:8] : '0;
    end
  end

  assign run.start       = start_q;
  assign run.abort       = abort_q;
  assign run.rank_mask   = train_mask;
  assign run.step_mask   = step_mask;
  assign run.load_ranks  = load_q;
  assign stat.flag_clear = {RANKS{flag_clear_q}};

  // ==========================================================================
  // Protocol error count
  // ==========================================================================
  // A write clears the count. An error in the cycle of the clear counts.
  logic proto_clear;

  assign proto_clear = write_fire && apb_paddr == REG_PROTO_ERR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      proto_count_q <= '0;
    end else if (proto_clear) begin
      proto_count_q <= PROTO_W'(stat.protocol_error);
    end else if (stat.protocol_error && proto_count_q != '1) begin
      proto_count_q <= proto_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_CAUSES-1:0] irq_events;
  logic [IRQ_CAUSES-1:0] irq_clear;

  always_comb begin
    irq_events = run.event_pulse;
    irq_events[IRQ_PROTOCOL] = run.event_pulse[IRQ_PROTOCOL] || stat.protocol_error;
    irq_events[IRQ_DRIFT] = run.event_pulse[IRQ_DRIFT] || stat.drift_event;
    irq_events[IRQ_COLLAPSE] = run.event_pulse[IRQ_COLLAPSE] || stat.collapse_event;
  end

  assign irq_clear = (write_fire && apb_paddr == REG_IRQ_STATUS) ? apb_pwdata[IRQ_CAUSES-1:0] : '0;

  // An event in the cycle of its clear leaves the bit set

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // Held low in reset from its first cycle, as every other output
  assign irq = irq_q && rst_n;

  // ==========================================================================
  // Code, edge and fail access
  // ==========================================================================
  assign access.code_rank = code_rank_q;
  assign access.code_kind = code_kind_e'(code_kind_q);
  assign access.code_index = code_index_q;
  assign access.edge_rank = edge_rank_q;
  assign access.edge_write = edge_write_q;
  assign access.edge_bit = edge_bit_q;
  assign access.fail_rank = fail_rank_q;
  assign access.fail_step = step_e'(fail_step_q);

  // ==========================================================================
  // Overrides
  // ==========================================================================
  // An accepted CODE_DATA write fills a one-entry buffer, and the write waits
  // in its access phase while the buffer is full. The buffer is not offered
  // from a tracking window's request to its hand-back, so the window's
  // centers do not move under it, nor is a read DQS or gate override offered
  // while the spacing of the previous one runs. Once offered it stays offered
  // until taken, which the code channel then does within a few cycles.
  logic  override_full_q;
  logic  override_offered_q;
  code_t override_code_q;
  logic  window_hold;
  logic  spacing_hold;
  logic  override_fire;

  assign window_hold    = run.window_hold || (run.owned && !run.busy);
  assign spacing_hold   = override_spacing &&
      (override_code_q.kind == CODE_RD_DQS || override_code_q.kind == CODE_GATE);
  assign override_ready = !override_full_q;
  assign override.valid = override_full_q &&
      (override_offered_q || !(window_hold || spacing_hold));
  assign override.code  = override_code_q;
  assign override_fire  = override.valid && override.ready;
  assign override_buffered = override_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      override_full_q    <= 1'b0;
      override_offered_q <= 1'b0;
    end else begin
      if (write_fire && code_write_q) begin
        override_full_q <= 1'b1;
      end else if (override_fire) begin
        override_full_q <= 1'b0;
      end
      override_offered_q <= override.valid && !override.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire && code_write_q) begin
      override_code_q <= '{
          rank: code_rank_q,
          kind: code_kind_e'(code_kind_q),
          index: code_index_q,
          value: apb_pwdata[CODE_W-1:0]
      };
    end
  end

endmodule
