// ============================================================================
// ow_share_ctl_if.sv : soft reset, drain and error status of ow_share
// ============================================================================

interface ow_share_ctl_if;
  import ow_pkg::*;

  logic                  soft_reset;       // pulse from CTRL
  logic                  soft_reset_busy;
  logic [31:0]           stray_count;
  logic                  ev_stray;
  logic                  ev_outside;
  logic [31:0]           violation_count;
  logic [AXI_ADDR_W-1:0] violation_addr;
  logic                  ev_violation;
  logic                  drain_busy;
  logic [WINDOWS-1:0]    windows_closed;   // old versions still held closed
  logic                  bist_outstanding; // any BIST ID outstanding at the controller

  modport regs(
      output soft_reset,
      input soft_reset_busy, input stray_count, input ev_stray, input ev_outside,
      input violation_count, input violation_addr, input ev_violation,
      input drain_busy, input windows_closed, input bist_outstanding
  );

  modport share(
      input soft_reset,
      output soft_reset_busy, output stray_count, output ev_stray, output ev_outside,
      output violation_count, output violation_addr, output ev_violation,
      output drain_busy, output windows_closed, output bist_outstanding
  );
endinterface
