// ============================================================================
// ow_fmap_ctl_if.sv : register reads and events of the failure map
// ============================================================================

// The registers forward every APB read in the failure map's address set and
// hold PREADY low until rd_ack. rd_addr is the APB byte offset.
interface ow_fmap_ctl_if;
  import ow_pkg::*;

  logic                  rd_req;
  logic [APB_ADDR_W-1:0] rd_addr;
  logic                  rd_ack;
  logic [31:0]           rd_data;

  logic                  classify;         // pulse from CTRL
  logic                  log_full;
  logic                  bitmap_overflow;
  logic                  classify_busy;
  logic                  ev_log_full;
  logic                  ev_write_error;
  logic                  ev_bitmap_overflow;

  modport regs(
      output rd_req, output rd_addr, input rd_ack, input rd_data,
      output classify, input log_full, input bitmap_overflow, input classify_busy,
      input ev_log_full, input ev_write_error, input ev_bitmap_overflow
  );

  modport fmap(
      input rd_req, input rd_addr, output rd_ack, output rd_data,
      input classify, output log_full, output bitmap_overflow, output classify_busy,
      output ev_log_full, output ev_write_error, output ev_bitmap_overflow
  );
endinterface
