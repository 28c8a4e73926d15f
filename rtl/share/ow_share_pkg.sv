// ============================================================================
// ow_share_pkg.sv : channel records and sizes of ow_share
// ============================================================================

package ow_share_pkg;
  import ow_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned PORTS = 2;
  localparam int unsigned MISSION_IDS = 1 << MISSION_ID_W;
  localparam int unsigned OUTSTANDING_W = 6;
  localparam int unsigned LOCAL_SLOT_W = $clog2(LOCAL_RESP_DEPTH);
  localparam int unsigned DISPOSE_DEPTH = 4;
  // One BIST beat for every write-order slot, so BIST writes can hold the
  // whole queue when the controller's W channel is the slow one
  localparam int unsigned BIST_W_DEPTH = WORDER_DEPTH;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned WORDER_COUNT_W = $clog2(WORDER_DEPTH + 1);
  localparam int unsigned DISPOSE_COUNT_W = $clog2(DISPOSE_DEPTH + 1);
  localparam int unsigned BIST_W_COUNT_W = $clog2(BIST_W_DEPTH + 1);
  // Requests held in the two-slot controller stage of a channel
  localparam int unsigned STAGE_COUNT_W = 2;

  // Mission bursts are cut into fragments of this many beats
  localparam int unsigned FRAGMENT_BEATS = 1;
  localparam int unsigned BURST_BEATS_W = 9;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned BALANCE_W = BURST_BEATS_W + 1;

  localparam int unsigned PORT_TM = 0;
  localparam int unsigned PORT_CPU = 1;

  // ==========================================================================
  // AXI response codes and fixed BIST fields
  // ==========================================================================
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BEAT = 3'd6;

  // ==========================================================================
  // Records
  // ==========================================================================
  typedef struct packed {
    logic [MISSION_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0]   addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic                    last_fragment;
  } mission_req_t;

  typedef struct packed {
    logic [DDR_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic                  raw;
  } ddr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } mission_w_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic [AXI_STRB_W-1:0]  strb;
    logic                   last;
    logic [AXI_CHECK_W-1:0] check;
  } ddr_w_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic [AXI_CHECK_W-1:0] check;
  } bist_w_t;

  // Responses as they leave the controller side, B with no data
  typedef struct packed {
    logic [DDR_ID_W-1:0]    id;
    logic [1:0]             resp;
    logic                   last;
    logic [AXI_DATA_W-1:0]  data;
    logic [AXI_CHECK_W-1:0] check;
  } ddr_r_t;

  typedef struct packed {
    logic [DDR_ID_W-1:0] id;
    logic [1:0]          resp;
  } ddr_b_t;

  typedef struct packed {
    logic [MISSION_ID_W-1:0] id;
    logic [1:0]              resp;
    logic                    last;
    logic [AXI_DATA_W-1:0]   data;
  } mission_r_t;

  typedef struct packed {
    logic [MISSION_ID_W-1:0] id;
    logic [1:0]              resp;
  } mission_b_t;

  // Write-order tag, one per granted AW
  typedef logic [SRC_W-1:0] worder_tag_t;

  // BIST request in the stage, and a BIST write with its W beat
  typedef struct packed {
    logic [BIST_ID_W-1:0]  id;
    logic [AXI_ADDR_W-1:0] addr;
  } bist_req_t;

  typedef struct packed {
    bist_req_t req;
    bist_w_t   w;
  } bist_write_t;

  // Port W disposition, one per granted AW of the port
  typedef struct packed {
    logic                    local_answer;
    logic [LOCAL_SLOT_W-1:0] slot;
  } dispose_t;

endpackage
