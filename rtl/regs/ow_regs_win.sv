// ============================================================================
// ow_regs_win.sv : quarantine window sets and their commit
// ============================================================================

module ow_regs_win
  import ow_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // Shadow registers
    input  logic                  shadow_write,
    input  logic    [        1:0] shadow_index,
    input  logic    [        1:0] shadow_field,
    input  logic    [  ROW_W-1:0] shadow_data,
    output logic    [       31:0] shadow_word,
    // Commit
    input  logic                  commit_write,
    input  logic                  map_ok,
    output logic                  commit_map_error,
    // Share unit status
    input  logic                  drain_busy,
    input  logic    [WINDOWS-1:0] windows_closed,
    // Window set
    output window_t [WINDOWS-1:0] windows_active,
    output logic                  window_commit,
    output logic    [WINDOWS-1:0] window_changed,
    output logic    [WINDOWS-1:0] window_new,
    // Status and locks
    output logic    [       31:0] status_word,
    output logic                  map_locked
);

  localparam logic [1:0] WINDOW_CTRL = 2'd0;
  localparam logic [1:0] WINDOW_FIRST = 2'd1;
  localparam logic [1:0] WINDOW_LAST = 2'd2;

  window_t [WINDOWS-1:0] windows_shadow_q;
  window_t [WINDOWS-1:0] windows_pending_q;
  window_t [WINDOWS-1:0] windows_active_q;
  logic                  pending_q;
  logic                  window_commit_q;
  logic    [WINDOWS-1:0] window_changed_q;
  logic    [WINDOWS-1:0] window_new_q;
  logic    [WINDOWS-1:0] active_valid;
  logic    [WINDOWS-1:0] pending_valid;
  logic                  shadow_valid;

  // ==========================================================================
  // Shadow set
  // ==========================================================================
  // Field 3 is refused by the decode, so the default is the last row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_shadow_q <= '0;
    end else if (shadow_write) begin
      unique case (shadow_field)
        WINDOW_CTRL: begin
          windows_shadow_q[shadow_index].valid <= shadow_data[0];
          windows_shadow_q[shadow_index].rank  <= shadow_data[5:4];
        end
        WINDOW_FIRST: windows_shadow_q[shadow_index].row_first <= shadow_data;
        default:      windows_shadow_q[shadow_index].row_last <= shadow_data;
      endcase
    end
  end

  always_comb begin
    shadow_word = '0;
    unique case (shadow_field)
      WINDOW_CTRL: begin
        shadow_word[0]   = windows_shadow_q[shadow_index].valid;
        shadow_word[5:4] = windows_shadow_q[shadow_index].rank;
      end
      WINDOW_FIRST: shadow_word[16:0] = windows_shadow_q[shadow_index].row_first;
      WINDOW_LAST:  shadow_word[16:0] = windows_shadow_q[shadow_index].row_last;
      default:      shadow_word = '0;
    endcase
  end

  // ==========================================================================
  // Status and locks
  // ==========================================================================
  always_comb begin
    for (int index = 0; index < WINDOWS; index++) begin
      active_valid[index]  = windows_active_q[index].valid;
      pending_valid[index] = (pending_q || window_commit_q) && windows_pending_q[index].valid;
    end
    shadow_valid = 1'b0;
    for (int index = 0; index < WINDOWS; index++) begin
      shadow_valid = shadow_valid || windows_shadow_q[index].valid;
    end
  end

  assign map_locked       = |active_valid || |pending_valid || |windows_closed;
  assign commit_map_error = shadow_valid && !map_ok;

  always_comb begin
    status_word      = '0;
    status_word[3:0] = active_valid;
    status_word[7:4] = windows_closed;
    status_word[8]   = drain_busy;
    // A set in its announce cycle still reads as pending
    status_word[9]   = pending_q || window_commit_q;
  end

  // ==========================================================================
  // Changed and new windows
  // ==========================================================================
  // Window w changes when it was valid and any field differs, and is new when
  // it becomes valid or changes
  function automatic logic window_differs(input window_t old_window, input window_t new_window);
    return old_window.valid != new_window.valid || old_window.rank != new_window.rank ||
        old_window.row_first != new_window.row_first || old_window.row_last != new_window.row_last;
  endfunction

  logic [WINDOWS-1:0] shadow_changed;
  logic [WINDOWS-1:0] shadow_new;
  logic [WINDOWS-1:0] pending_changed;
  logic [WINDOWS-1:0] pending_new;

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      shadow_changed[w] = windows_active_q[w].valid &&
          window_differs(windows_active_q[w], windows_shadow_q[w]);
      shadow_new[w] = windows_shadow_q[w].valid &&
          (!windows_active_q[w].valid || shadow_changed[w]);
      pending_changed[w] = windows_active_q[w].valid &&
          window_differs(windows_active_q[w], windows_pending_q[w]);
      pending_new[w] = windows_pending_q[w].valid &&
          (!windows_active_q[w].valid || pending_changed[w]);
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  // A set is taken in the first cycle with no drain and no hold on a window
  // it changes. The pulse announces it in the next cycle, and the active set
  // is loaded on the edge after the pulse, together with the holds and
  // drains of the share unit. No set is taken in the cycle of a pulse,
  // because those holds and drains show only from the next cycle.
  logic shadow_free;
  logic pending_free;
  logic activate_shadow;
  logic activate_pending;

  assign shadow_free = !drain_busy && !window_commit_q && (shadow_changed & windows_closed) == '0;
  assign pending_free = pending_q && !drain_busy && !window_commit_q &&
                        (pending_changed & windows_closed) == '0;
  assign activate_shadow = commit_write && shadow_free;
  assign activate_pending = !commit_write && pending_free;

  // Pending set, replaced by a later commit. It also holds the set during its
  // pulse, so a commit written in that cycle becomes the next pending set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (commit_write) begin
      pending_q <= !shadow_free;
    end else if (pending_free) begin
      pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_pending_q <= '0;
    end else if (commit_write) begin
      windows_pending_q <= windows_shadow_q;
    end
  end

  // Commit pulse and masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_commit_q  <= 1'b0;
      window_changed_q <= '0;
      window_new_q     <= '0;
    end else begin
      window_commit_q <= activate_shadow || activate_pending;
      if (activate_shadow) begin
        window_changed_q <= shadow_changed;
        window_new_q     <= shadow_new;
      end else if (activate_pending) begin
        window_changed_q <= pending_changed;
        window_new_q     <= pending_new;
      end else begin
        window_changed_q <= '0;
        window_new_q     <= '0;
      end
    end
  end

  // Active set, on the edge after the pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows_active_q <= '0;
    end else if (window_commit_q) begin
      windows_active_q <= windows_pending_q;
    end
  end

  assign windows_active = windows_active_q;
  assign window_commit  = window_commit_q;
  assign window_changed = window_changed_q;
  assign window_new     = window_new_q;

endmodule
