// ============================================================================
// ow_regs.sv : APB registers, commands, status and interrupt
// ============================================================================

module ow_regs
  import ow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    // verilator lint_off UNUSEDSIGNAL
    // Every write is a whole word and protection is not checked
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    // BIST reset, block reset or soft reset
    output logic bist_rst_n,

    ow_cfg_if.regs       cfg,
    ow_prog_if.regs      prog,
    ow_seq_ctl_if.regs   seq_ctl,
    ow_share_ctl_if.regs share_ctl,
    ow_fmap_ctl_if.regs  fmap_ctl
);

  // ==========================================================================
  // Reset values
  // ==========================================================================
  localparam mode_e MODE_RESET = MODE_ONLINE;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = WEIGHT_W'(4);
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  localparam geometry_t GEOMETRY_RESET = '{
      rank_last: '1,
      bg_last: '1,
      ba_last: '1,
      row_last: '1,
      col_last: '1
  };

  // Reset address map, as AXI bit of the first bit of each field
  localparam int unsigned RESET_AXI_COL = 6;
  localparam int unsigned RESET_AXI_BG = 13;
  localparam int unsigned RESET_AXI_BA = 15;
  localparam int unsigned RESET_AXI_ROW = 17;
  localparam int unsigned RESET_AXI_RANK = 34;

  // Evaluated at elaboration only, so it carries no coverage points
  // verilator coverage_off
  function automatic map_t reset_map();
    map_t selects;
    for (int index = 0; index < COL_W; index++) begin
      selects[PHYS_COL_LSB+index] = MAP_SEL_W'(RESET_AXI_COL + index);
    end
    for (int index = 0; index < ROW_W; index++) begin
      selects[PHYS_ROW_LSB+index] = MAP_SEL_W'(RESET_AXI_ROW + index);
    end
    for (int index = 0; index < BA_W; index++) begin
      selects[PHYS_BA_LSB+index] = MAP_SEL_W'(RESET_AXI_BA + index);
    end
    for (int index = 0; index < BG_W; index++) begin
      selects[PHYS_BG_LSB+index] = MAP_SEL_W'(RESET_AXI_BG + index);
    end
    for (int index = 0; index < RANK_W; index++) begin
      selects[PHYS_RANK_LSB+index] = MAP_SEL_W'(RESET_AXI_RANK + index);
    end
    return selects;
  endfunction
  // verilator coverage_on

  localparam map_t MAP_RESET = reset_map();

  // ==========================================================================
  // Address decode
  // ==========================================================================
  function automatic logic in_words(input logic [APB_ADDR_W-1:0] offset,
                                    input logic [APB_ADDR_W-1:0] first,
                                    input logic [APB_ADDR_W-1:0] last);
    return offset >= first && offset <= last;
  endfunction

  logic aligned;

  assign aligned = paddr[1:0] == 2'b00;

  // Blocks addressed by index
  logic                   range_hit;
  logic [RANGE_IDX_W-1:0] range_index;
  logic [            1:0] range_field;
  logic                   map_hit;
  logic [            2:0] map_index;
  logic                   window_hit;
  logic [            1:0] window_index;
  logic [            1:0] window_field;
  logic                   prog_hit;
  logic [ PROG_IDX_W-1:0] prog_index;
  logic                   prog_high;
  logic                   fmap_set;

  localparam logic [1:0] RANGE_ROW_FIRST = 2'd0;
  localparam logic [1:0] RANGE_ROW_LAST = 2'd1;
  localparam logic [1:0] RANGE_COL = 2'd2;
  localparam logic [1:0] RANGE_BANK = 2'd3;

  assign range_hit = in_words(paddr, REG_RANGE_BASE, REG_RANGE_BASE + 16'h3C);
  assign range_index = paddr[5:4];
  assign range_field = paddr[3:2];
  assign map_hit = in_words(paddr, REG_MAP_BASE, REG_MAP_BASE + 16'h1C);
  assign map_index = paddr[4:2];
  assign window_field = paddr[3:2];
  assign window_hit = in_words(
      paddr, REG_WINDOW_BASE, REG_WINDOW_BASE + 16'h3C
  ) && window_field != 2'd3;
  assign window_index = paddr[5:4];
  assign prog_hit = in_words(paddr, REG_PROGRAM_BASE, REG_PROGRAM_BASE + 16'h1FC);
  assign prog_index = paddr[8:3];
  assign prog_high = paddr[2];

  assign fmap_set = aligned && (in_words(
      paddr, REG_LOG_COUNT, REG_WERR_INFO
  ) || in_words(
      paddr, REG_BITMAP_OVF, REG_FAIL_COUNT
  ) || in_words(
      paddr, REG_DQ_COUNT_BASE, REG_DQ_COUNT_BASE + 16'(4 * (DQ_LANES - 1))
  ) || in_words(
      paddr, REG_COL_COUNT_BASE, REG_COL_COUNT_BASE + 16'(4 * (COLUMNS - 1))
  ) || in_words(
      paddr, REG_ROW_TABLE_BASE, REG_ROW_TABLE_BASE + 16'(8 * ROW_TABLE_SIZE - 4)
  ) || in_words(
      paddr, REG_LOG_BASE, 16'h2FFC
  ) || in_words(
      paddr, REG_BITMAP_WINDOW, 16'h5FFC
  ));

  // ==========================================================================
  // Register state
  // ==========================================================================
  mode_e                       mode_q;
  logic      [   IRQ_BITS-1:0] irq_status_q;
  logic      [   IRQ_BITS-1:0] irq_enable_q;
  logic      [ PROG_IDX_W-1:0] diag_q;
  logic      [           63:0] seed_q;
  logic      [   DQ_LANES-1:0] bg_word_q;
  geometry_t                   geometry_q;
  range_t    [     RANGES-1:0] ranges_q;
  map_t                        map_q;
  logic      [   WEIGHT_W-1:0] weight_tm_q;
  logic      [   WEIGHT_W-1:0] weight_cpu_q;
  logic      [    SHARE_W-1:0] share_q;
  logic      [THRESHOLD_W-1:0] lane_threshold_q;
  logic      [THRESHOLD_W-1:0] row_threshold_q;
  logic      [THRESHOLD_W-1:0] col_threshold_q;
  logic      [      ROW_W-1:0] bitmap_row_q;
  logic      [     RANK_W-1:0] bitmap_rank_q;
  logic                        map_error_q;
  logic      [ AXI_ADDR_W-1:0] violation_addr_q;

  // Command pulses
  logic                        start_q;
  logic                        abort_q;
  logic                        soft_reset_q;
  logic                        classify_q;

  logic                        map_ok;
  logic      [           31:0] prog_apb_data;

  // Window sets
  window_t   [    WINDOWS-1:0] windows_active;
  logic                        window_commit;
  logic      [    WINDOWS-1:0] window_changed;
  logic      [    WINDOWS-1:0] window_new;
  logic                        commit_map_error;
  logic      [           31:0] window_word;
  logic      [           31:0] window_status_word;

  // ==========================================================================
  // Busy guards
  // ==========================================================================
  // A command pulse in flight counts as busy, so the unit's own flag may
  // follow one cycle after the pulse.
  logic                        run_busy;
  logic                        reset_busy;

  assign run_busy   = seq_ctl.busy || start_q;
  assign reset_busy = share_ctl.soft_reset_busy || soft_reset_q;

  // ==========================================================================
  // Access rules
  // ==========================================================================
  logic local_hit;
  logic writable;
  logic locked;
  logic value_error;

  always_comb begin
    local_hit = 1'b1;
    writable  = 1'b1;
    locked    = 1'b0;
    if (!aligned) begin
      local_hit = 1'b0;
    end else if (range_hit || map_hit || prog_hit) begin
      locked = 1'b1;
    end else if (window_hit) begin
      locked = 1'b0;
    end else begin
      unique case (paddr)
        REG_ID, REG_STATUS, REG_STRAY_COUNT, REG_VIOL_COUNT, REG_VIOL_ADDR_LO,
        REG_VIOL_ADDR_HI, REG_WINDOW_STATUS: begin
          writable = 1'b0;
        end
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PORT_WEIGHT, REG_WINDOW_COMMIT: begin
          locked = 1'b0;
        end
        REG_MODE, REG_DIAG, REG_SEED_LO, REG_SEED_HI, REG_BG_WORD0, REG_BG_WORD1,
        REG_BG_WORD2, REG_GEOM_ROW, REG_GEOM_BANK, REG_SHARE, REG_STORM,
        REG_BITMAP_BASE: begin
          locked = 1'b1;
        end
        default: begin
          local_hit = 1'b0;
        end
      endcase
    end
  end

  // Field values refused on write
  logic [WEIGHT_W-1:0] new_weight_tm;
  logic [WEIGHT_W-1:0] new_weight_cpu;

  assign new_weight_tm  = pwdata[0+:WEIGHT_W];
  assign new_weight_cpu = pwdata[8+:WEIGHT_W];

  always_comb begin
    value_error = 1'b0;
    if (local_hit) begin
      unique case (paddr)
        REG_MODE: begin
          value_error = pwdata[1:0] == MODE_RESERVED;
        end
        REG_PORT_WEIGHT: begin
          value_error = new_weight_tm == '0 || new_weight_tm > WEIGHT_MAX ||
                        new_weight_cpu == '0 || new_weight_cpu > WEIGHT_MAX;
        end
        default: begin
          value_error = 1'b0;
        end
      endcase
    end
  end

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // The address and data decode is registered in the setup phase, which APB
  // holds stable into the access phase, so prdata and pslverr come from flops.
  // The checks against run status are made in the access phase, because the
  // status can change between the two phases.
  logic                  access;
  logic                  capture;
  logic                  fmap_read;
  logic                  read_error;
  logic                  fmap_req_q;
  logic [APB_ADDR_W-1:0] fmap_addr_q;
  logic [          31:0] read_data;

  logic                  decoded_q;
  logic                  write_q;
  logic                  fmap_read_q;
  logic                  read_error_q;
  logic                  write_refused_q;
  logic                  locked_q;
  logic                  start_write_q;
  logic                  classify_write_q;
  logic                  map_write_q;
  logic                  mode_write_q;
  logic                  commit_write_q;
  logic [          31:0] read_data_q;

  assign access     = psel && penable;
  assign capture    = psel && !(access && pready);
  assign fmap_read  = !pwrite && fmap_set;
  assign read_error = !pwrite && !local_hit && !fmap_set;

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
      write_q          <= pwrite;
      fmap_read_q      <= fmap_read;
      read_error_q     <= read_error;
      write_refused_q  <= !local_hit || !writable || value_error;
      locked_q         <= locked;
      start_write_q    <= local_hit && paddr == REG_CTRL && pwdata[CTRL_START];
      classify_write_q <= local_hit && paddr == REG_CTRL && pwdata[CTRL_CLASSIFY];
      map_write_q      <= local_hit && map_hit;
      mode_write_q     <= local_hit && paddr == REG_MODE;
      commit_write_q   <= local_hit && paddr == REG_WINDOW_COMMIT;
      read_data_q      <= read_error ? '0 : read_data;
    end
  end

  // Failure map reads, held until acknowledged
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fmap_req_q <= 1'b0;
    end else if (fmap_req_q) begin
      fmap_req_q <= !fmap_ctl.rd_ack;
    end else begin
      fmap_req_q <= psel && fmap_read;
    end
  end

  always_ff @(posedge clk) begin
    if (psel && !fmap_req_q) begin
      fmap_addr_q <= paddr;
    end
  end

  assign fmap_ctl.rd_req  = fmap_req_q;
  assign fmap_ctl.rd_addr = fmap_addr_q;

  // Refusals that depend on run and window status
  logic start_blocked;
  logic classify_blocked;
  logic map_blocked;
  logic mode_blocked;
  logic write_error;
  logic write_fire;
  logic write_accept;

  // An online or diagnostic run with SHARE 0 would never get a token
  assign start_blocked = run_busy || reset_busy || seq_ctl.state == RUN_FATAL ||
                         (mode_q != MODE_OFFLINE && share_q == '0);
  assign classify_blocked = run_busy || fmap_ctl.classify_busy || classify_q;
  assign mode_blocked = reset_busy || share_ctl.bist_outstanding;
  assign write_error = write_refused_q || (locked_q && run_busy) ||
                       (start_write_q && start_blocked) || (map_write_q && map_blocked) ||
                       (mode_write_q && mode_blocked) || (commit_write_q && commit_map_error) ||
                       (classify_write_q && classify_blocked);

  always_comb begin
    if (!rst_n || !access || !decoded_q) begin
      pready = 1'b0;
    end else if (fmap_read_q) begin
      pready = fmap_req_q && fmap_ctl.rd_ack;
    end else begin
      pready = 1'b1;
    end
  end

  assign write_fire   = pready && write_q && !write_error;

  // The same write without the reset term of pready, for registers whose
  // reset branch comes first. With write_fire there, the reset and the write
  // are exclusive conditions, and the else-if leaves an open value in the
  // equivalence reference. A decoded write never has fmap_read_q set.
  assign write_accept = access && decoded_q && write_q && !write_error;
  assign pslverr      = pready && (write_q ? write_error : read_error_q);
  assign prdata       = fmap_read_q ? fmap_ctl.rd_data : read_data_q;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  logic   [          31:0] status_word;
  logic   [          31:0] range_word;
  logic   [          31:0] map_word;
  error_e                  status_error;
  logic   [PROG_IDX_W-1:0] status_index;

  // A fatal error after a refused START replaces the map error in the same
  // cycle that STATE shows it
  logic                    map_error_shown;

  assign map_error_shown = map_error_q && !seq_ctl.ev_fatal;
  assign status_error    = map_error_shown ? ERR_MAP : seq_ctl.error;
  assign status_index    = map_error_shown ? '0 : seq_ctl.error_index;

  always_comb begin
    status_word        = '0;
    status_word[3:0]   = seq_ctl.state;
    status_word[4]     = run_busy;
    status_word[5]     = reset_busy;
    status_word[6]     = fmap_ctl.log_full;
    status_word[7]     = fmap_ctl.bitmap_overflow;
    status_word[11:8]  = status_error;
    status_word[21:16] = status_index;
    status_word[22]    = share_ctl.drain_busy;
    status_word[23]    = fmap_ctl.classify_busy;
  end

  always_comb begin
    range_word = '0;
    unique case (range_field)
      RANGE_ROW_FIRST: range_word[16:0] = ranges_q[range_index].first.row;
      RANGE_ROW_LAST:  range_word[16:0] = ranges_q[range_index].last.row;
      RANGE_COL: begin
        range_word[6:0]   = ranges_q[range_index].first.col;
        range_word[22:16] = ranges_q[range_index].last.col;
      end
      RANGE_BANK: begin
        range_word[1:0]   = ranges_q[range_index].first.rank;
        range_word[5:4]   = ranges_q[range_index].first.bg;
        range_word[9:8]   = ranges_q[range_index].first.ba;
        range_word[17:16] = ranges_q[range_index].last.rank;
        range_word[21:20] = ranges_q[range_index].last.bg;
        range_word[25:24] = ranges_q[range_index].last.ba;
      end
    endcase
  end

  // Physical bits 30 and 31 do not exist and read as zero
  always_comb begin
    map_word = '0;
    for (int bit_index = 0; bit_index < PHYS_W; bit_index++) begin
      if (3'(bit_index / 4) == map_index) begin
        map_word[8*(bit_index%4)+:MAP_SEL_W] = map_q[bit_index];
      end
    end
  end

  always_comb begin
    read_data = '0;
    if (range_hit) begin
      read_data = range_word;
    end else if (map_hit) begin
      read_data = map_word;
    end else if (window_hit) begin
      read_data = window_word;
    end else if (prog_hit) begin
      read_data = prog_apb_data;
    end else begin
      unique case (paddr)
        REG_ID:            read_data = BLOCK_ID;
        REG_MODE:          read_data[1:0] = mode_q;
        REG_STATUS:        read_data = status_word;
        REG_IRQ_STATUS:    read_data[IRQ_BITS-1:0] = irq_status_q;
        REG_IRQ_ENABLE:    read_data[IRQ_BITS-1:0] = irq_enable_q;
        REG_DIAG:          read_data[PROG_IDX_W-1:0] = diag_q;
        REG_SEED_LO:       read_data = seed_q[31:0];
        REG_SEED_HI:       read_data = seed_q[63:32];
        REG_BG_WORD0:      read_data = bg_word_q[31:0];
        REG_BG_WORD1:      read_data = bg_word_q[63:32];
        REG_BG_WORD2:      read_data[7:0] = bg_word_q[71:64];
        REG_GEOM_ROW:      read_data[16:0] = geometry_q.row_last;
        REG_GEOM_BANK: begin
          read_data[6:0]   = geometry_q.col_last;
          read_data[9:8]   = geometry_q.ba_last;
          read_data[13:12] = geometry_q.bg_last;
          read_data[17:16] = geometry_q.rank_last;
        end
        REG_PORT_WEIGHT: begin
          read_data[2:0]  = weight_tm_q;
          read_data[10:8] = weight_cpu_q;
        end
        REG_SHARE:         read_data[7:0] = share_q;
        REG_STORM: begin
          read_data[7:0]   = lane_threshold_q;
          read_data[15:8]  = row_threshold_q;
          read_data[23:16] = col_threshold_q;
        end
        REG_BITMAP_BASE: begin
          read_data[16:0]  = bitmap_row_q;
          read_data[25:24] = bitmap_rank_q;
        end
        REG_STRAY_COUNT:   read_data = share_ctl.stray_count;
        REG_VIOL_COUNT:    read_data = share_ctl.violation_count;
        REG_VIOL_ADDR_LO:  read_data = violation_addr_q[31:0];
        REG_VIOL_ADDR_HI:  read_data[7:0] = violation_addr_q[39:32];
        REG_WINDOW_STATUS: read_data = window_status_word;
        default:           read_data = '0;
      endcase
    end
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================
  logic write_ctrl;
  logic start_request;
  logic start_refused;
  logic commit_refused;

  assign write_ctrl = write_fire && paddr == REG_CTRL;
  assign start_request = write_ctrl && pwdata[CTRL_START] && !pwdata[CTRL_SOFT_RESET];
  assign start_refused = start_request && !map_ok;
  assign commit_refused = pready && write_q && commit_write_q && commit_map_error &&
                          !write_refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q           <= MODE_RESET;
      irq_enable_q     <= '0;
      diag_q           <= '0;
      seed_q           <= '0;
      bg_word_q        <= '0;
      geometry_q       <= GEOMETRY_RESET;
      ranges_q         <= '0;
      map_q            <= MAP_RESET;
      weight_tm_q      <= WEIGHT_RESET;
      weight_cpu_q     <= WEIGHT_RESET;
      share_q          <= '0;
      lane_threshold_q <= '0;
      row_threshold_q  <= '0;
      col_threshold_q  <= '0;
      bitmap_row_q     <= '0;
      bitmap_rank_q    <= '0;
    end else if (write_accept) begin
      if (range_hit) begin
        unique case (range_field)
          RANGE_ROW_FIRST: ranges_q[range_index].first.row <= pwdata[16:0];
          RANGE_ROW_LAST:  ranges_q[range_index].last.row <= pwdata[16:0];
          RANGE_COL: begin
            ranges_q[range_index].first.col <= pwdata[6:0];
            ranges_q[range_index].last.col  <= pwdata[22:16];
          end
          RANGE_BANK: begin
            ranges_q[range_index].first.rank <= pwdata[1:0];
            ranges_q[range_index].first.bg   <= pwdata[5:4];
            ranges_q[range_index].first.ba   <= pwdata[9:8];
            ranges_q[range_index].last.rank  <= pwdata[17:16];
            ranges_q[range_index].last.bg    <= pwdata[21:20];
            ranges_q[range_index].last.ba    <= pwdata[25:24];
          end
        endcase
      end else if (map_hit) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (4 * map_index + lane < PHYS_W) begin
            map_q[4*map_index+lane] <= pwdata[8*lane+:MAP_SEL_W];
          end
        end
      end else begin
        unique case (paddr)
          REG_MODE:       mode_q <= mode_e'(pwdata[1:0]);
          REG_IRQ_ENABLE: irq_enable_q <= pwdata[IRQ_BITS-1:0];
          REG_DIAG:       diag_q <= pwdata[PROG_IDX_W-1:0];
          REG_SEED_LO:    seed_q[31:0] <= pwdata;
          REG_SEED_HI:    seed_q[63:32] <= pwdata;
          REG_BG_WORD0:   bg_word_q[31:0] <= pwdata;
          REG_BG_WORD1:   bg_word_q[63:32] <= pwdata;
          REG_BG_WORD2:   bg_word_q[71:64] <= pwdata[7:0];
          REG_GEOM_ROW:   geometry_q.row_last <= pwdata[16:0];
          REG_GEOM_BANK: begin
            geometry_q.col_last  <= pwdata[6:0];
            geometry_q.ba_last   <= pwdata[9:8];
            geometry_q.bg_last   <= pwdata[13:12];
            geometry_q.rank_last <= pwdata[17:16];
          end
          REG_PORT_WEIGHT: begin
            weight_tm_q  <= new_weight_tm;
            weight_cpu_q <= new_weight_cpu;
          end
          REG_SHARE:      share_q <= pwdata[7:0];
          REG_STORM: begin
            lane_threshold_q <= pwdata[7:0];
            row_threshold_q  <= pwdata[15:8];
            col_threshold_q  <= pwdata[23:16];
          end
          REG_BITMAP_BASE: begin
            bitmap_row_q  <= pwdata[16:0];
            bitmap_rank_q <= pwdata[25:24];
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Window sets
  // ==========================================================================
  ow_regs_win u_win (
      .clk             (clk),
      .rst_n           (rst_n),
      .shadow_write    (write_fire && window_hit),
      .shadow_index    (window_index),
      .shadow_field    (window_field),
      .shadow_data     (pwdata[ROW_W-1:0]),
      .shadow_word     (window_word),
      .commit_write    (write_fire && paddr == REG_WINDOW_COMMIT),
      .map_ok          (map_ok),
      .commit_map_error(commit_map_error),
      .drain_busy      (share_ctl.drain_busy),
      .windows_closed  (share_ctl.windows_closed),
      .windows_active  (windows_active),
      .window_commit   (window_commit),
      .window_changed  (window_changed),
      .window_new      (window_new),
      .status_word     (window_status_word),
      .map_locked      (map_blocked)
  );

  // ==========================================================================
  // Violation address
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      violation_addr_q <= '0;
    end else if (share_ctl.ev_violation && !irq_status_q[IRQ_VIOLATION]) begin
      violation_addr_q <= share_ctl.violation_addr;
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  // SOFT_RESET drops a START or ABORT of the same write, because the
  // sequencer is held in reset in the cycle that the pulse would reach it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q      <= 1'b0;
      abort_q      <= 1'b0;
      soft_reset_q <= 1'b0;
      classify_q   <= 1'b0;
      map_error_q  <= 1'b0;
    end else begin
      start_q      <= start_request && map_ok;
      abort_q      <= write_ctrl && pwdata[CTRL_ABORT] && !pwdata[CTRL_SOFT_RESET] && seq_ctl.busy;
      soft_reset_q <= write_ctrl && pwdata[CTRL_SOFT_RESET];
      classify_q   <= write_ctrl && pwdata[CTRL_CLASSIFY];
      if (start_refused) begin
        map_error_q <= 1'b1;
      end else if (start_request || (write_ctrl && pwdata[CTRL_SOFT_RESET]) ||
                   seq_ctl.ev_fatal || seq_ctl.ev_prog_error) begin
        map_error_q <= 1'b0;
      end
    end
  end

  assign bist_rst_n           = rst_n && !soft_reset_q;
  assign seq_ctl.start        = start_q;
  assign seq_ctl.abort        = abort_q;
  assign share_ctl.soft_reset = soft_reset_q;
  assign fmap_ctl.classify    = classify_q;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [IRQ_BITS-1:0] irq_events;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_events                  = '0;
    irq_events[IRQ_DONE]        = seq_ctl.ev_done;
    irq_events[IRQ_PROG_ERROR]  = seq_ctl.ev_prog_error;
    irq_events[IRQ_FATAL]       = seq_ctl.ev_fatal;
    irq_events[IRQ_LOG_FULL]    = fmap_ctl.ev_log_full;
    irq_events[IRQ_VIOLATION]   = share_ctl.ev_violation;
    irq_events[IRQ_MAP_ERROR]   = start_refused || commit_refused;
    irq_events[IRQ_BITMAP_OVF]  = fmap_ctl.ev_bitmap_overflow;
    irq_events[IRQ_WRITE_ERROR] = fmap_ctl.ev_write_error;
  end

  // Stray and outside responses raise FATAL through the sequencer's state
  // change, so their own events are not used here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_share_events;
  assign unused_share_events = share_ctl.ev_stray ^ share_ctl.ev_outside;
  // verilator lint_on UNUSEDSIGNAL

  assign irq_clear = (write_fire && paddr == REG_IRQ_STATUS) ? pwdata[IRQ_BITS-1:0] : '0;

  // An event in the cycle of its clear leaves the bit set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
    end
  end

  assign irq                  = rst_n && |(irq_status_q & irq_enable_q);

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  assign cfg.mode             = mode_q;
  assign cfg.seed             = seed_q;
  assign cfg.bg_word          = bg_word_q;
  assign cfg.geometry         = geometry_q;
  assign cfg.ranges           = ranges_q;
  assign cfg.map              = map_q;
  assign cfg.diag_index       = diag_q;
  assign cfg.weight_tm        = weight_tm_q;
  assign cfg.weight_cpu       = weight_cpu_q;
  assign cfg.share            = share_q;
  assign cfg.lane_threshold   = lane_threshold_q;
  assign cfg.row_threshold    = row_threshold_q;
  assign cfg.col_threshold    = col_threshold_q;
  assign cfg.bitmap_rank      = bitmap_rank_q;
  assign cfg.bitmap_row_first = bitmap_row_q;
  assign cfg.windows          = windows_active;
  assign cfg.window_commit    = window_commit;
  assign cfg.window_changed   = window_changed;
  assign cfg.window_new       = window_new;

  // ==========================================================================
  // Map check and program store
  // ==========================================================================
  ow_regs_map_check u_map_check (
      .clk   (clk),
      .rst_n (rst_n),
      .map   (map_q),
      .map_ok(map_ok)
  );

  ow_regs_prog u_prog (
      .clk      (clk),
      .wr_en    (write_fire && prog_hit),
      .wr_index (prog_index),
      .wr_high  (prog_high),
      .wr_data  (pwdata),
      .apb_index(prog_index),
      .apb_high (prog_high),
      .apb_data (prog_apb_data),
      .seq_addr (prog.rd_addr),
      .seq_data (prog.rd_data)
  );

endmodule
